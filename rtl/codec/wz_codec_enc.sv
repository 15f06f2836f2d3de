// =============================================================================
// wz_codec_enc.sv : Tile encoder with format choice and range
// =============================================================================

module wz_codec_enc
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               cache_codec_enc_valid,
    output logic               cache_codec_enc_ready,
    input  wz_codec_enc_tile_t cache_codec_enc_tile,
    input  wz_codec_beat_t     cache_codec_enc_beat,
    output logic               codec_cache_enc_valid,
    input  logic               codec_cache_enc_ready,
    output wz_codec_enc_info_t codec_cache_enc_info,
    output wz_codec_enc_beat_t codec_cache_enc_beat,
    output logic               codec_cache_enc_corrected,
    output logic               codec_enc_idle
);

  localparam int unsigned SlotBeats = 10 * MSAA_MAX;
  localparam int unsigned BufDepth = 2 * SlotBeats;
  localparam int unsigned BufAddrW = $clog2(BufDepth);

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_FIT,
    RD_SCAN,
    RD_DRAIN,
    RD_DECIDE,
    RD_EMIT
  } read_state_e;

  typedef logic [31:0] value_t;

  function automatic logic [BufAddrW-1:0] buf_addr(input logic slot,
                                                   input logic [BufAddrW-1:0] beat);
    return BufAddrW'(slot ? SlotBeats : 0) + beat;
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================

  logic                                         slot_release;
  logic                                         read_slot_q;
  logic               [       PLANES-1:0]       tab_done;
  logic                                         in_write;
  logic                                         in_write_slot;
  logic               [CODEC_BEATS_W-1:0]       in_write_beat;
  logic               [   AXI_DATA_W-1:0]       in_write_data;
  logic                                         slot_full;
  wz_codec_enc_tile_t                           work_tile;
  logic               [       POINTS-1:0][31:0] slot_points;
  logic               [    STENCIL_W-1:0]       slot_stencil;
  logic                                         slot_uniform;
  value_t                                       slot_min;
  value_t                                       slot_max;
  logic                                         in_idle;

  wz_codec_enc_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_codec_enc_valid(cache_codec_enc_valid),
      .cache_codec_enc_ready(cache_codec_enc_ready),
      .cache_codec_enc_tile (cache_codec_enc_tile),
      .cache_codec_enc_beat (cache_codec_enc_beat),
      .enc_read_slot        (read_slot_q),
      .enc_slot_release     (slot_release),
      .enc_write            (in_write),
      .enc_write_slot       (in_write_slot),
      .enc_write_beat       (in_write_beat),
      .enc_write_data       (in_write_data),
      .enc_slot_full        (slot_full),
      .enc_slot_tile        (work_tile),
      .enc_slot_points      (slot_points),
      .enc_slot_stencil     (slot_stencil),
      .enc_slot_uniform     (slot_uniform),
      .enc_slot_min         (slot_min),
      .enc_slot_max         (slot_max),
      .enc_in_idle          (in_idle)
  );

  // ===========================================================================
  // Read side: control
  // ===========================================================================

  read_state_e                            read_state_q;
  logic               [              3:0] fit_step_q;
  logic               [CODEC_BEATS_W-1:0] read_beat_q;
  logic                                   advance;
  logic                                   buf_read;
  logic                                   read_last;
  logic                                   pipe_busy;
  logic                                   reads_done_q;
  logic               [CODEC_BEATS_W-1:0] work_depth_beats;
  logic               [CODEC_BEATS_W-1:0] emit_reads;
  logic                                   skip_fit;
  logic                                   out_valid_q;
  wz_codec_enc_beat_t                     out_beat_q;
  wz_codec_enc_info_t                     info_q;
  logic                                   pair_b_q;
  logic               [     HEADER_W-1:0] header_q;

  assign work_depth_beats = depth_beats(work_tile.format, work_tile.samples_log2);
  assign emit_reads = (info_q.state == TSTATE_RAW) ? info_q.beats : work_depth_beats;
  assign skip_fit = !work_tile.compress_en || !slot_uniform;
  assign advance = !out_valid_q || codec_cache_enc_ready;
  assign buf_read = advance && (read_state_q == RD_SCAN || (read_state_q == RD_EMIT && !reads_done_q));
  assign read_last = (read_state_q == RD_SCAN) ? (read_beat_q == work_depth_beats - 1'b1) :
      (read_beat_q == emit_reads - 1'b1);
  assign slot_release = out_valid_q && codec_cache_enc_ready && out_beat_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= RD_IDLE;
      read_slot_q  <= 1'b0;
      fit_step_q   <= '0;
      read_beat_q  <= '0;
      reads_done_q <= 1'b0;
    end else begin
      case (read_state_q)
        RD_IDLE: begin
          if (slot_full) begin
            read_state_q <= skip_fit ? RD_DECIDE : RD_FIT;
            fit_step_q   <= '0;
          end
        end
        RD_FIT: begin
          fit_step_q <= fit_step_q + 1'b1;
          if (fit_step_q == 4'd7 && &tab_done) begin
            read_state_q <= RD_SCAN;
            read_beat_q  <= '0;
          end
        end
        RD_SCAN: begin
          if (buf_read) begin
            read_beat_q <= read_beat_q + 1'b1;
            if (read_last) begin
              read_state_q <= RD_DRAIN;
            end
          end
        end
        RD_DRAIN: begin
          if (!pipe_busy) begin
            read_state_q <= RD_DECIDE;
          end
        end
        RD_DECIDE: begin
          read_state_q <= RD_EMIT;
          read_beat_q  <= '0;
          reads_done_q <= 1'b0;
        end
        RD_EMIT: begin
          if (buf_read) begin
            read_beat_q  <= read_beat_q + 1'b1;
            reads_done_q <= read_last;
          end
          if (slot_release) begin
            read_state_q <= RD_IDLE;
            read_slot_q  <= !read_slot_q;
          end
        end
        default: read_state_q <= RD_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Read side: plane fit
  // ===========================================================================

  logic signed [SLOPE_W-1:0] gx_q    [PLANES];
  logic signed [SLOPE_W-1:0] gy_q    [PLANES];
  eval_t                     base_q  [PLANES];
  eval_t                     corner_q[PLANES];
  eval_t                     anchor_q[PLANES];
  logic                      usable_q[PLANES];
  table_t                    tab_x   [PLANES];
  table_t                    tab_y   [PLANES];
  table_t                    tab_s   [PLANES];

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    logic        [        5:0] ref_pixel;
    logic        [        5:0] x_pixel;
    logic        [        5:0] y_pixel;
    value_t                    ref_value;
    value_t                    x_value;
    value_t                    y_value;
    logic signed [SLOPE_W-1:0] x_diff;
    logic signed [SLOPE_W-1:0] y_diff;

    assign ref_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd0);
    assign x_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd1);
    assign y_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd2);
    assign ref_value = slot_points[3*plane];
    assign x_value = slot_points[3*plane+1];
    assign y_value = slot_points[3*plane+2];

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

    always_ff @(posedge clk) begin
      if (read_state_q == RD_IDLE) begin
        gx_q[plane] <= (plane == PLANE_WIDE) ? x_diff : x_diff <<< 1;
        gy_q[plane] <= (plane == PLANE_WIDE) ? y_diff : y_diff <<< 1;
      end
    end

    wz_codec_plane_tab u_tab (
        .clk             (clk),
        .rst_n           (rst_n),
        .tab_load        (read_state_q == RD_FIT && fit_step_q == 4'd0),
        .tab_samples_log2(work_tile.samples_log2),
        .tab_gx          (gx_q[plane]),
        .tab_gy          (gy_q[plane]),
        .tab_x           (tab_x[plane]),
        .tab_y           (tab_y[plane]),
        .tab_s           (tab_s[plane]),
        .tab_done        (tab_done[plane])
    );

    // Base puts the reference sample at 64 * value + 32 before the floor
    always_ff @(posedge clk) begin
      if (read_state_q == RD_FIT && fit_step_q == 4'd4) begin
        corner_q[plane] <= tab_x[plane][morton_x(ref_pixel)] + tab_y[plane][morton_y(ref_pixel)];
        anchor_q[plane] <= (EVAL_W'(ref_value) <<< FRAC_W) + EVAL_W'(32) - tab_s[plane][0];
      end
      if (read_state_q == RD_FIT && fit_step_q == 4'd5) begin
        base_q[plane] <= anchor_q[plane] - corner_q[plane];
      end
      if (read_state_q == RD_FIT && fit_step_q == 4'd6) begin
        usable_q[plane] <= fits_signed(base_q[plane], base_w(work_tile.format)) &&
            fits_signed(EVAL_W'(gx_q[plane]), slope_w(work_tile.format)) &&
            fits_signed(EVAL_W'(gy_q[plane]), slope_w(work_tile.format));
      end
    end
  end

  // ===========================================================================
  // Read side: buffer read and correction
  // ===========================================================================

  logic [AXI_DATA_W-1:0] buf_rdata;
  logic                  buf_single;
  logic                  buf_double;

  wz_codec_buf #(
      .DEPTH(BufDepth)
  ) u_buf (
      .clk       (clk),
      .buf_write (in_write && in_write_beat < CODEC_BEATS_W'(SlotBeats)),
      .buf_waddr (buf_addr(in_write_slot, BufAddrW'(in_write_beat))),
      .buf_wdata (in_write_data),
      .buf_read  (buf_read),
      .buf_raddr (buf_addr(read_slot_q, BufAddrW'(read_beat_q))),
      .buf_rdata (buf_rdata),
      .buf_single(buf_single),
      .buf_double(buf_double)
  );

  // Stage valid bits: p1 buffer read, p2 corrected, p3 sums, p4 residual, p5 fields
  logic [5:1]                    pipe_valid_q;
  logic [5:1]                    pipe_last_q;
  logic [5:1]                    pipe_emit_q;
  logic [5:2]                    pipe_error_q;
  logic [5:1][CODEC_BEATS_W-1:0] pipe_beat_q;
  logic [5:2][   AXI_DATA_W-1:0] pipe_data_q;

  assign pipe_busy = |pipe_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_enc_corrected <= 1'b0;
    end else begin
      codec_cache_enc_corrected <= 1'b0;
      if (advance) begin
        pipe_valid_q <= {pipe_valid_q[4:1], buf_read};
        codec_cache_enc_corrected <= pipe_valid_q[1] && buf_single;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pipe_last_q[1]  <= read_last;
      pipe_emit_q[1]  <= read_state_q == RD_EMIT;
      pipe_beat_q[1]  <= read_beat_q;
      pipe_data_q[2]  <= buf_rdata;
      pipe_error_q[2] <= buf_double;
      for (int unsigned stage = 2; stage <= 5; stage++) begin
        pipe_last_q[stage] <= pipe_last_q[stage-1];
        pipe_emit_q[stage] <= pipe_emit_q[stage-1];
        pipe_beat_q[stage] <= pipe_beat_q[stage-1];
      end
      for (int unsigned stage = 3; stage <= 5; stage++) begin
        pipe_data_q[stage]  <= pipe_data_q[stage-1];
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Read side: plane evaluation per lane
  // ===========================================================================

  eval_t                          sum_xb_q  [      PLANES] [SAMPLE_LANES];
  eval_t                          sum_ys_q  [      PLANES] [SAMPLE_LANES];
  value_t                         depth_q   [SAMPLE_LANES];
  logic signed [       RES_W-1:0] diff_q    [      PLANES] [SAMPLE_LANES];
  logic                           fit_q     [      PLANES] [SAMPLE_LANES];
  logic        [   W32_RES41-1:0] field41_q [SAMPLE_LANES];
  logic        [     W32_RES21:0] field21_q [SAMPLE_LANES];
  logic        [SAMPLE_LANES-1:0] lane_on_q;

  for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
    logic        [SAMPLE_IDX_W-1:0] sample;
    logic        [             5:0] pixel;
    logic        [             2:0] slot;
    logic                           first_fits;
    logic signed [       RES_W-1:0] chosen;
    logic        [   W32_RES41-1:0] negated41;
    logic        [   W32_RES21-1:0] negated21;

    assign sample = lane_sample(work_tile.format, pipe_beat_q[2], 4'(lane));
    assign pixel  = sample_pixel(sample, work_tile.samples_log2);
    assign slot   = sample_slot(sample[2:0], work_tile.samples_log2);

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_eval
      always_ff @(posedge clk) begin
        if (advance) begin
          sum_xb_q[plane][lane] <= base_q[plane] + tab_x[plane][morton_x(pixel)];
          sum_ys_q[plane][lane] <= tab_y[plane][morton_y(pixel)] + tab_s[plane][slot];
        end
      end

      // Predicted minus stored value, floored: the residual negated
      always_ff @(posedge clk) begin
        if (advance) begin
          diff_q[plane][lane] <= RES_W'((sum_xb_q[plane][lane] + sum_ys_q[plane][lane] -
                                         (signed'(EVAL_W'(depth_q[lane])) <<< FRAC_W)) >>> FRAC_W);
        end
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          if (plane == PLANE_WIDE) begin
            fit_q[plane][lane] <=
                fits_residual(EVAL_W'(diff_q[plane][lane]), res41_w(work_tile.format));
          end else begin
            fit_q[plane][lane] <=
                fits_residual(EVAL_W'(diff_q[plane][lane]), res21_w(work_tile.format));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        depth_q[lane] <= lane_depth(work_tile.format, pipe_data_q[2], 4'(lane));
      end
    end

    // Fields of the chosen format, from the residual stage
    assign first_fits = pair_b_q ? fits_residual(
        EVAL_W'(diff_q[PLANE_TR][lane]), res21_w(work_tile.format)
    ) : fits_residual(
        EVAL_W'(diff_q[PLANE_TL][lane]), res21_w(work_tile.format)
    );
    assign chosen = pair_b_q ? (first_fits ? diff_q[PLANE_TR][lane] : diff_q[PLANE_BL][lane]) :
        (first_fits ? diff_q[PLANE_TL][lane] : diff_q[PLANE_BR][lane]);
    assign negated41 = W32_RES41'(-diff_q[PLANE_WIDE][lane]);
    assign negated21 = W32_RES21'(-chosen);

    always_ff @(posedge clk) begin
      if (advance) begin
        field41_q[lane] <= negated41;
        field21_q[lane] <= {negated21, !first_fits};
        lane_on_q[lane] <= is_d16(work_tile.format) || lane < WORD_LANES;
      end
    end
  end

  // ===========================================================================
  // Read side: scan verdicts
  // ===========================================================================

  logic ok41_q;
  logic ok_pair_a_q;
  logic ok_pair_b_q;
  logic scan_error_q;
  logic beat_ok41;
  logic beat_ok_pair_a;
  logic beat_ok_pair_b;

  always_comb begin
    beat_ok41      = 1'b1;
    beat_ok_pair_a = 1'b1;
    beat_ok_pair_b = 1'b1;
    for (int unsigned j = 0; j < SAMPLE_LANES; j++) begin
      if (lane_on_q[j]) begin
        beat_ok41 &= fit_q[PLANE_WIDE][j];
        beat_ok_pair_a &= fit_q[PLANE_TL][j] || fit_q[PLANE_BR][j];
        beat_ok_pair_b &= fit_q[PLANE_TR][j] || fit_q[PLANE_BL][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_state_q == RD_IDLE) begin
      ok41_q       <= 1'b1;
      ok_pair_a_q  <= 1'b1;
      ok_pair_b_q  <= 1'b1;
      scan_error_q <= 1'b0;
    end else if (advance && pipe_valid_q[5] && !pipe_emit_q[5]) begin
      ok41_q       <= ok41_q && beat_ok41;
      ok_pair_a_q  <= ok_pair_a_q && beat_ok_pair_a;
      ok_pair_b_q  <= ok_pair_b_q && beat_ok_pair_b;
      scan_error_q <= scan_error_q || pipe_error_q[5];
    end
  end

  // ===========================================================================
  // Read side: format choice, header and range
  // ===========================================================================

  wz_tile_state_e                   decide_state;
  logic                             decide_pair_b;
  logic            [HIZ_CODE_W-1:0] min_code;
  logic            [  HIZ_CODE_W:0] max_code;
  wz_codec_plane_t                  plane_param   [PLANES];

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_param
    assign plane_param[plane].base = BASE_W'(base_q[plane]);
    assign plane_param[plane].gx   = gx_q[plane];
    assign plane_param[plane].gy   = gy_q[plane];
  end

  always_comb begin
    decide_state  = TSTATE_RAW;
    decide_pair_b = 1'b0;
    if (!skip_fit) begin
      if (ok41_q && usable_q[PLANE_WIDE]) begin
        decide_state = TSTATE_C41;
      end else if (ok_pair_a_q && usable_q[PLANE_TL] && usable_q[PLANE_BR]) begin
        decide_state = TSTATE_C21;
      end else if (ok_pair_b_q && usable_q[PLANE_TR] && usable_q[PLANE_BL]) begin
        decide_state  = TSTATE_C21;
        decide_pair_b = 1'b1;
      end
    end
  end

  assign min_code = HIZ_CODE_W'(hiz_code(work_tile.format, slot_min) >> 1);
  assign max_code = hiz_code(work_tile.format, slot_max);

  always_ff @(posedge clk) begin
    if (read_state_q == RD_DECIDE) begin
      info_q.state <= decide_state;
      info_q.beats <= block_beats(work_tile.format, work_tile.samples_log2, decide_state);
      info_q.range_lo <= (min_code > HIZ_FLOOR_MAX) ? HIZ_FLOOR_MAX : min_code;
      info_q.range_hi <= (max_code[0] && max_code[HIZ_CODE_W:1] != HIZ_CEIL_MAX) ?
          max_code[HIZ_CODE_W:1] + 1'b1 : max_code[HIZ_CODE_W:1];
      pair_b_q <= decide_pair_b;
      if (decide_state == TSTATE_C41) begin
        header_q <= header_pack(work_tile.format, CODE_ONE_PLANE, slot_stencil,
                                plane_param[PLANE_WIDE], '0);
      end else if (decide_pair_b) begin
        header_q <= header_pack(
            work_tile.format,
            CODE_TWO_PLANES,
            slot_stencil,
            plane_param[PLANE_TR],
            plane_param[PLANE_BL]
        );
      end else begin
        header_q <= header_pack(
            work_tile.format,
            CODE_TWO_PLANES,
            slot_stencil,
            plane_param[PLANE_TL],
            plane_param[PLANE_BR]
        );
      end
    end
  end

  // ===========================================================================
  // Read side: packing and output
  // ===========================================================================

  logic [      FIELD_W-1:0] pack_q;
  logic [      FIELD_W-1:0] pack_next;
  logic [    SLICE21_W-1:0] slice;
  logic [              1:0] slice_index;
  logic                     slice_closes;
  logic [CODEC_BEATS_W-1:0] block_beat;
  logic [      CHUNK_W-1:0] chunk;
  logic                     tile_error_q;

  always_comb begin
    slice = '0;
    for (int unsigned j = 0; j < SAMPLE_LANES; j++) begin
      if (info_q.state == TSTATE_C41) begin
        if (is_d16(work_tile.format)) begin
          slice[D16_RES41*j+:D16_RES41] = field41_q[j][D16_RES41-1:0];
        end else if (j < WORD_LANES) begin
          slice[W32_RES41*j+:W32_RES41] = field41_q[j];
        end
      end else begin
        if (is_d16(work_tile.format)) begin
          slice[(D16_RES21+1)*j+:D16_RES21+1] = field21_q[j][D16_RES21:0];
        end else if (j < WORD_LANES) begin
          slice[(W32_RES21+1)*j+:W32_RES21+1] = field21_q[j];
        end
      end
    end
  end

  assign slice_index = (info_q.state == TSTATE_C41) ? pipe_beat_q[5][1:0] : {1'b0, pipe_beat_q[5][0]};
  assign slice_closes = (info_q.state == TSTATE_C41) ? (pipe_beat_q[5][1:0] == 2'd3) : pipe_beat_q[5][0];
  assign block_beat = (info_q.state == TSTATE_C41) ? pipe_beat_q[5] >> 2 : pipe_beat_q[5] >> 1;
  assign chunk = (block_beat < CODEC_BEATS_W'(HEADER_CHUNKS)) ? header_q[CHUNK_W*block_beat[1:0]+:CHUNK_W] : '0;

  always_comb begin
    pack_next = pack_q;
    if (info_q.state == TSTATE_C41) begin
      pack_next[SLICE41_W*slice_index+:SLICE41_W] = slice[SLICE41_W-1:0];
    end else begin
      pack_next[SLICE21_W*slice_index[0]+:SLICE21_W] = slice;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && pipe_valid_q[5] && pipe_emit_q[5]) begin
      pack_q <= pack_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      tile_error_q <= 1'b0;
    end else begin
      if (read_state_q == RD_DECIDE) begin
        tile_error_q <= scan_error_q;
      end else if (advance && pipe_valid_q[5] && pipe_emit_q[5]) begin
        tile_error_q <= tile_error_q || pipe_error_q[5];
      end
      if (advance) begin
        out_valid_q <= pipe_valid_q[5] && pipe_emit_q[5] && (info_q.state == TSTATE_RAW || slice_closes);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && pipe_valid_q[5] && pipe_emit_q[5]) begin
      out_beat_q.data <= (info_q.state == TSTATE_RAW) ? pipe_data_q[5] : {chunk, pack_next};
      out_beat_q.stencil_plane <= (info_q.state == TSTATE_RAW) && (pipe_beat_q[5] >= work_depth_beats);
      out_beat_q.last <= pipe_last_q[5];
      out_beat_q.error <= tile_error_q || pipe_error_q[5];
    end
  end

  assign codec_cache_enc_valid = out_valid_q;
  assign codec_cache_enc_beat = out_beat_q;
  assign codec_cache_enc_info = info_q;
  assign codec_enc_idle = in_idle && read_state_q == RD_IDLE && !out_valid_q;

endmodule
