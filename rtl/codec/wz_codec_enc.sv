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
    input  wz_codec_beat_t           cache_codec_enc_beat,
    output logic                     codec_cache_enc_valid,
    input  logic                     codec_cache_enc_ready,
    output wz_codec_enc_info_t       codec_cache_enc_info,
    output wz_codec_enc_beat_t       codec_cache_enc_beat,
    output logic               [1:0] codec_cache_enc_corrected,
    output logic                     codec_enc_idle
);

  localparam int unsigned SlotBeats = 10 * MSAA_MAX;
  localparam int unsigned BufDepth = 2 * SlotBeats;
  localparam int unsigned BufAddrW = $clog2(BufDepth);

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_FIT,
    SC_SCAN,
    SC_DRAIN,
    SC_DECIDE
  } scan_state_e;

  typedef logic [31:0] value_t;

  function automatic logic [BufAddrW-1:0] buf_addr(input logic slot,
                                                   input logic [BufAddrW-1:0] beat);
    return BufAddrW'(slot ? SlotBeats : 0) + beat;
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================

  logic                                         slot_release;

  logic                                         release_slot;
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
      .enc_release_slot     (release_slot),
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
  // Scan side: control
  // ===========================================================================

  scan_state_e                           read_state_q;
  logic              [              3:0] fit_step_q;
  logic              [CODEC_BEATS_W-1:0] read_beat_q;
  logic                                  buf_read;
  logic                                  scan_read;
  logic                                  read_last;
  logic                                  pipe_busy;
  logic              [CODEC_BEATS_W-1:0] work_depth_beats;
  logic                                  skip_fit;
  logic                                  side_slot_q;
  logic                                  job_valid;
  logic                                  job_ready;
  wz_codec_enc_job_t                     job;
  logic                                  raw_active;
  logic                                  raw_read;
  logic                                  raw_slot;
  // The buffer address takes only the beat bits that a slot of this build needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [CODEC_BEATS_W-1:0] raw_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  raw_release;
  logic                                  raw_release_slot;

  assign work_depth_beats = depth_beats(work_tile.format, work_tile.samples_log2);
  assign skip_fit = !work_tile.compress_en || !slot_uniform;

  // The residual pass and a raw write-back share the buffer read port
  assign scan_read = read_state_q == SC_SCAN && !raw_active;
  assign buf_read = scan_read || raw_read;
  assign read_last = read_beat_q == work_depth_beats - 1'b1;
  assign job_valid = read_state_q == SC_DECIDE && job_ready;

  // A compressed tile leaves its slot once its fields are held, a raw one after its last beat
  assign slot_release = (job_valid && job.info.state != TSTATE_RAW) || raw_release;
  assign release_slot = raw_release ? raw_release_slot : read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= SC_IDLE;
      read_slot_q  <= 1'b0;
      side_slot_q  <= 1'b0;
      fit_step_q   <= '0;
      read_beat_q  <= '0;
    end else begin
      case (read_state_q)
        SC_IDLE: begin
          if (slot_full) begin
            read_state_q <= skip_fit ? SC_DECIDE : SC_FIT;
            fit_step_q   <= '0;
          end
        end
        SC_FIT: begin
          fit_step_q <= fit_step_q + 1'b1;
          if (fit_step_q == 4'd7 && &tab_done) begin
            read_state_q <= SC_SCAN;
            read_beat_q  <= '0;
          end
        end
        SC_SCAN: begin
          if (scan_read) begin
            read_beat_q <= read_beat_q + 1'b1;
            if (read_last) begin
              read_state_q <= SC_DRAIN;
            end
          end
        end
        SC_DRAIN: begin
          if (!pipe_busy) begin
            read_state_q <= SC_DECIDE;
          end
        end
        SC_DECIDE: begin
          if (job_ready) begin
            read_state_q <= SC_IDLE;
            read_slot_q  <= !read_slot_q;
            if (!skip_fit) begin
              side_slot_q <= !side_slot_q;
            end
          end
        end
        default: read_state_q <= SC_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Scan side: plane fit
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
      if (read_state_q == SC_IDLE) begin
        gx_q[plane] <= (plane == PLANE_WIDE) ? x_diff : x_diff <<< 1;
        gy_q[plane] <= (plane == PLANE_WIDE) ? y_diff : y_diff <<< 1;
      end
    end

    wz_codec_plane_tab u_tab (
        .clk             (clk),
        .rst_n           (rst_n),
        .tab_load        (read_state_q == SC_FIT && fit_step_q == 4'd0),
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
      if (read_state_q == SC_FIT && fit_step_q == 4'd4) begin
        corner_q[plane] <= tab_x[plane][morton_x(ref_pixel)] + tab_y[plane][morton_y(ref_pixel)];
        anchor_q[plane] <= (EVAL_W'(ref_value) <<< FRAC_W) + EVAL_W'(32) - tab_s[plane][0];
      end
      if (read_state_q == SC_FIT && fit_step_q == 4'd5) begin
        base_q[plane] <= anchor_q[plane] - corner_q[plane];
      end
      if (read_state_q == SC_FIT && fit_step_q == 4'd6) begin
        usable_q[plane] <= fits_signed(base_q[plane], base_w(work_tile.format)) &&
            fits_signed(EVAL_W'(gx_q[plane]), slope_w(work_tile.format)) &&
            fits_signed(EVAL_W'(gy_q[plane]), slope_w(work_tile.format));
      end
    end
  end

  // ===========================================================================
  // Scan side: buffer read and correction
  // ===========================================================================

  logic [AXI_DATA_W-1:0] buf_rdata;
  logic                  buf_single;
  logic                  buf_double;
  logic                  side_single;

  wz_codec_buf #(
      .DEPTH(BufDepth)
  ) u_buf (
      .clk(clk),
      .buf_write(in_write && in_write_beat < CODEC_BEATS_W'(SlotBeats)),
      .buf_waddr(buf_addr(in_write_slot, BufAddrW'(in_write_beat))),
      .buf_wdata(in_write_data),
      .buf_read(buf_read),
      .buf_raddr(raw_read ? buf_addr(
          raw_slot, BufAddrW'(raw_beat)
      ) : buf_addr(
          read_slot_q, BufAddrW'(read_beat_q)
      )),
      .buf_rdata(buf_rdata),
      .buf_single(buf_single),
      .buf_double(buf_double)
  );

  // Stage valid bits: p1 buffer read, p2 corrected, p3 sums, p4 residual, p5 fields
  logic [           5:1]                    pipe_valid_q;
  logic [           5:2]                    pipe_error_q;
  logic [           5:1][CODEC_BEATS_W-1:0] pipe_beat_q;
  logic [AXI_DATA_W-1:0]                    pipe_data_q;
  logic                                     scan_corrected;

  assign pipe_busy = |pipe_valid_q;
  assign scan_corrected = pipe_valid_q[1] && buf_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_enc_corrected <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[4:1], scan_read};
      codec_cache_enc_corrected <= 2'(scan_corrected) + 2'(side_single);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      pipe_beat_q[1] <= read_beat_q;
    end
    if (pipe_valid_q[1]) begin
      pipe_beat_q[2]  <= pipe_beat_q[1];
      pipe_data_q     <= buf_rdata;
      pipe_error_q[2] <= buf_double;
    end
    for (int unsigned stage = 3; stage <= 5; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_beat_q[stage]  <= pipe_beat_q[stage-1];
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Scan side: plane evaluation per lane
  // ===========================================================================

  eval_t                          sum_xb_q  [      PLANES] [SAMPLE_LANES];
  eval_t                          sum_ys_q  [      PLANES] [SAMPLE_LANES];
  value_t                         depth_q   [SAMPLE_LANES];
  logic signed [       RES_W-1:0] diff_q    [      PLANES] [SAMPLE_LANES];
  logic                           fit_q     [      PLANES] [SAMPLE_LANES];
  logic        [   W32_RES41-1:0] field41_q [SAMPLE_LANES];
  logic        [     W32_RES21:0] field21a_q[SAMPLE_LANES];
  logic        [     W32_RES21:0] field21b_q[SAMPLE_LANES];
  logic        [SAMPLE_LANES-1:0] lane_on_q;

  for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
    logic [SAMPLE_IDX_W-1:0] sample;
    logic [             5:0] pixel;
    logic [             2:0] slot;
    logic                    tl_fits;
    logic                    tr_fits;
    logic [   W32_RES41-1:0] negated41;
    logic [   W32_RES21-1:0] negated21a;
    logic [   W32_RES21-1:0] negated21b;

    assign sample = lane_sample(work_tile.format, pipe_beat_q[2], 4'(lane));
    assign pixel  = sample_pixel(sample, work_tile.samples_log2);
    assign slot   = sample_slot(sample[2:0], work_tile.samples_log2);

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_eval
      always_ff @(posedge clk) begin
        if (pipe_valid_q[2]) begin
          sum_xb_q[plane][lane] <= base_q[plane] + tab_x[plane][morton_x(pixel)];
          sum_ys_q[plane][lane] <= tab_y[plane][morton_y(pixel)] + tab_s[plane][slot];
        end
      end

      // Predicted minus stored value, floored: the residual negated
      always_ff @(posedge clk) begin
        if (pipe_valid_q[3]) begin
          diff_q[plane][lane] <= RES_W'((sum_xb_q[plane][lane] + sum_ys_q[plane][lane] -
                                         (signed'(EVAL_W'(depth_q[lane])) <<< FRAC_W)) >>> FRAC_W);
        end
      end

      always_ff @(posedge clk) begin
        if (pipe_valid_q[4]) begin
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
      if (pipe_valid_q[2]) begin
        depth_q[lane] <= lane_depth(work_tile.format, pipe_data_q, 4'(lane));
      end
    end

    // Fields of every candidate format, kept until the choice is made
    assign tl_fits = fits_residual(EVAL_W'(diff_q[PLANE_TL][lane]), res21_w(work_tile.format));
    assign tr_fits = fits_residual(EVAL_W'(diff_q[PLANE_TR][lane]), res21_w(work_tile.format));
    assign negated41 = W32_RES41'(-diff_q[PLANE_WIDE][lane]);
    assign negated21a = W32_RES21'(tl_fits ? -diff_q[PLANE_TL][lane] : -diff_q[PLANE_BR][lane]);
    assign negated21b = W32_RES21'(tr_fits ? -diff_q[PLANE_TR][lane] : -diff_q[PLANE_BL][lane]);

    always_ff @(posedge clk) begin
      if (pipe_valid_q[4]) begin
        field41_q[lane]  <= negated41;
        field21a_q[lane] <= {negated21a, !tl_fits};
        field21b_q[lane] <= {negated21b, !tr_fits};
        lane_on_q[lane]  <= is_d16(work_tile.format) || lane < WORD_LANES;
      end
    end
  end

  // ===========================================================================
  // Scan side: verdicts and held fields
  // ===========================================================================

  logic                 ok41_q;
  logic                 ok_pair_a_q;
  logic                 ok_pair_b_q;
  logic                 scan_error_q;
  logic                 beat_ok41;
  logic                 beat_ok_pair_a;
  logic                 beat_ok_pair_b;
  logic [SLICE41_W-1:0] slice41;
  logic [SLICE21_W-1:0] slice21a;
  logic [SLICE21_W-1:0] slice21b;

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
      if (is_d16(work_tile.format)) begin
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

  always_ff @(posedge clk) begin
    if (read_state_q == SC_IDLE) begin
      ok41_q       <= 1'b1;
      ok_pair_a_q  <= 1'b1;
      ok_pair_b_q  <= 1'b1;
      scan_error_q <= 1'b0;
    end else if (pipe_valid_q[5]) begin
      ok41_q       <= ok41_q && beat_ok41;
      ok_pair_a_q  <= ok_pair_a_q && beat_ok_pair_a;
      ok_pair_b_q  <= ok_pair_b_q && beat_ok_pair_b;
      scan_error_q <= scan_error_q || pipe_error_q[5];
    end
  end

  // ===========================================================================
  // Scan side: format choice, header and range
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

  always_comb begin
    job.info.state = decide_state;
    job.info.beats = block_beats(work_tile.format, work_tile.samples_log2, decide_state);
    job.info.range_lo = hiz_code_round(min_code, 1'b0, 1'b0);
    job.info.range_hi = hiz_code_round(max_code[HIZ_CODE_W:1], max_code[0], 1'b1);
    job.format = work_tile.format;
    job.samples_log2 = work_tile.samples_log2;
    job.pair_b = decide_pair_b;
    job.tile_slot = read_slot_q;
    job.side_slot = side_slot_q;
    job.error = scan_error_q;
    if (decide_state == TSTATE_C41) begin
      job.header =
          header_pack(work_tile.format, CODE_ONE_PLANE, slot_stencil, plane_param[PLANE_WIDE], '0);
    end else if (decide_pair_b) begin
      job.header = header_pack(
        work_tile.format,
        CODE_TWO_PLANES,
        slot_stencil,
        plane_param[PLANE_TR],
        plane_param[PLANE_BL]
      );
    end else begin
      job.header = header_pack(
        work_tile.format,
        CODE_TWO_PLANES,
        slot_stencil,
        plane_param[PLANE_TL],
        plane_param[PLANE_BR]
      );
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
      .side_write           (pipe_valid_q[5]),
      .side_write_slot      (side_slot_q),
      .side_write_beat      (pipe_beat_q[5]),
      .side_write_data      ({slice21b, slice21a, slice41}),
      .raw_active           (raw_active),
      .raw_read             (raw_read),
      .raw_slot             (raw_slot),
      .raw_beat             (raw_beat),
      .raw_rdata            (buf_rdata),
      .raw_double           (buf_double),
      .raw_release          (raw_release),
      .raw_release_slot     (raw_release_slot),
      .side_single          (side_single),
      .codec_cache_enc_valid(codec_cache_enc_valid),
      .codec_cache_enc_ready(codec_cache_enc_ready),
      .codec_cache_enc_info (codec_cache_enc_info),
      .codec_cache_enc_beat (codec_cache_enc_beat),
      .out_idle             (out_idle)
  );

  assign codec_enc_idle = in_idle && read_state_q == SC_IDLE && out_idle;

endmodule
