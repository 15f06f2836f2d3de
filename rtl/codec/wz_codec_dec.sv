// =============================================================================
// wz_codec_dec.sv : Tile decoder with block checker
// =============================================================================

module wz_codec_dec
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               cache_codec_dec_valid,
    output logic               cache_codec_dec_ready,
    input  wz_codec_dec_tile_t cache_codec_dec_tile,
    input  wz_codec_beat_t     cache_codec_dec_beat,
    output logic               codec_cache_dec_valid,
    input  logic               codec_cache_dec_ready,
    output wz_codec_dec_lines_t codec_cache_dec_lines,
    output logic               codec_cache_dec_corrected,
    output logic               codec_dec_idle
);

  // Largest block is 2:1 of a 32-bit tile at the sample ceiling, two block beats a row
  localparam int unsigned SlotBeats = 4 * MSAA_MAX;
  localparam int unsigned SlotRows = SlotBeats / 2;
  localparam int unsigned BufDepth = 2 * SlotRows;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned BlockRowW = $clog2(SlotRows);
  localparam int unsigned HoldBeats = CODEC_LINES * BEATS_PER_LINE;
  localparam int unsigned GroupLanes = HoldBeats * SAMPLE_LANES;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_PASS,
    RD_PAD,
    RD_DROP
  } read_state_e;

  // Per-transfer context carried down the read pipeline, because a slot is freed at its
  // last read and its next block can then overwrite the tile record and the verdicts
  typedef struct packed {
    logic                     slot;
    logic                     last;
    logic [CODEC_BEATS_W-1:0] beat;
    wz_codec_dec_tile_t       tile;
    logic [STENCIL_W-1:0]     stencil;
    logic                     header_bad;
    logic                     length_bad;
  } read_tag_t;

  // Stage valid bits: p1 buffer read, p2 corrected, p3 carry-save sums, p4 low half, p5 value
  logic      [5:1] pipe_valid_q;
  read_tag_t [5:1] pipe_tag_q;

  function automatic logic [BufAddrW-1:0] buf_addr(input logic slot, input logic [BlockRowW-1:0] row);
    return BufAddrW'(slot ? SlotRows : 0) + BufAddrW'(row);
  endfunction

  // ===========================================================================
  // Input side: block beats into a slot, header chunks captured
  // ===========================================================================

  logic                                   in_fire;
  logic                                   running_q;
  logic                                   in_raw;
  logic                                   fill_slot_q;
  logic               [CODEC_BEATS_W-1:0] in_count_q;
  logic               [              1:0] slot_busy_q;
  logic               [              1:0] slot_full_q;
  logic               [              1:0] head_in_q;
  logic                                   slot_release;
  read_state_e                            read_state_q;
  logic                                   read_slot_q;
  logic                                   release_slot;
  logic                                   pass_take;
  logic               [              1:0] tab_done     [2];

  logic                                   i1_valid_q;
  logic                                   i1_slot_q;
  logic                                   i1_last_q;
  logic               [CODEC_BEATS_W-1:0] i1_beat_q;
  logic               [   AXI_DATA_W-1:0] i1_data_q;
  wz_codec_dec_tile_t                     i1_tile_q;

  wz_codec_dec_tile_t                     tile_q       [2];
  logic               [     HEADER_W-1:0] header_q     [2];
  logic               [CODEC_BEATS_W-1:0] count_q      [2];
  logic                                   chunk_rsvd_q [2];

  assign in_raw = cache_codec_dec_tile.state == TSTATE_RAW;
  // The port stays closed until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign cache_codec_dec_ready = running_q && (in_raw ? pass_take : !slot_busy_q[fill_slot_q]);
  assign in_fire = cache_codec_dec_valid && cache_codec_dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q <= 1'b0;
      in_count_q  <= '0;
      i1_valid_q  <= 1'b0;
    end else begin
      i1_valid_q <= in_fire && !in_raw;
      if (in_fire) begin
        in_count_q <= cache_codec_dec_beat.last ? '0 : in_count_q + 1'b1;
        if (cache_codec_dec_beat.last && !in_raw) begin
          fill_slot_q <= !fill_slot_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !in_raw) begin
      i1_slot_q <= fill_slot_q;
      i1_last_q <= cache_codec_dec_beat.last;
      i1_beat_q <= in_count_q;
      i1_data_q <= cache_codec_dec_beat.data;
      i1_tile_q <= cache_codec_dec_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      count_q[i1_slot_q] <= i1_beat_q + 1'b1;
      if (i1_beat_q == '0) begin
        tile_q[i1_slot_q]       <= i1_tile_q;
        header_q[i1_slot_q]     <= HEADER_W'(i1_data_q[AXI_DATA_W-1:FIELD_W]);
        chunk_rsvd_q[i1_slot_q] <= 1'b0;
      end else if (i1_beat_q < CODEC_BEATS_W'(HEADER_CHUNKS)) begin
        header_q[i1_slot_q][CHUNK_W*i1_beat_q[1:0]+:CHUNK_W] <= i1_data_q[AXI_DATA_W-1:FIELD_W];
      end else if (i1_data_q[AXI_DATA_W-1:FIELD_W] != '0) begin
        chunk_rsvd_q[i1_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_full_q <= '0;
      head_in_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (in_fire && !in_raw && cache_codec_dec_beat.last && fill_slot_q == 1'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (slot_release && release_slot == 1'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
        if (i1_valid_q && i1_last_q && i1_slot_q == 1'(slot)) begin
          slot_full_q[slot] <= 1'b1;
        end else if (slot_release && release_slot == 1'(slot)) begin
          slot_full_q[slot] <= 1'b0;
        end
        if (i1_valid_q && (i1_last_q || i1_beat_q == CODEC_BEATS_W'(HEADER_CHUNKS - 1)) && i1_slot_q == 1'(slot)) begin
          head_in_q[slot] <= 1'b1;
        end else if (slot_release && release_slot == 1'(slot)) begin
          head_in_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Setup side: header checks and plane tables, from the block's header chunks on
  // ===========================================================================

  logic               [          1:0] setup_active_q;
  logic               [          1:0] setup_done_q;
  logic               [          1:0] setup_end;
  logic                               header_bad_q   [2];
  logic                               one_plane_q    [2];
  logic               [STENCIL_W-1:0] stencil_q      [2];
  wz_codec_plane_t                    plane_q        [2] [2];
  table_t                             tab_x          [2] [2];
  table_t                             tab_y          [2] [2];
  table_t                             tab_s          [2] [2];

  // Each slot sets up on its own, so the two can overlap
  for (genvar slot = 0; slot < 2; slot++) begin : g_setup
    logic               [        2:0] step_q;
    logic                             start;
    wz_codec_dec_tile_t               tile;
    logic               [HEADER_W-1:0] header;
    logic               [        1:0] code;
    logic               [HEADER_W-1:0] used_mask;

    assign tile = tile_q[slot];
    assign header = header_q[slot];
    assign code = header[1:0];
    assign used_mask = (HEADER_W'(1) << header_used(tile.format, tile.state)) - 1'b1;

    // The plane tables of a freed slot are rewritten only once its last transfer has
    // passed the table lookup
    assign start = !setup_active_q[slot] && head_in_q[slot] && !setup_done_q[slot] &&
        !(pipe_valid_q[1] && pipe_tag_q[1].slot == 1'(slot)) && !(pipe_valid_q[2] && pipe_tag_q[2].slot == 1'(slot));
    assign setup_end[slot] = setup_active_q[slot] && step_q == 3'd5 && &tab_done[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        setup_active_q[slot] <= 1'b0;
        step_q               <= '0;
      end else begin
        if (start) begin
          setup_active_q[slot] <= 1'b1;
          step_q               <= '0;
        end else if (setup_end[slot]) begin
          setup_active_q[slot] <= 1'b0;
        end else if (setup_active_q[slot] && step_q != 3'd5) begin
          step_q <= step_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (setup_active_q[slot] && step_q == 3'd0) begin
        plane_q[slot][0] <= header_plane(tile.format, header, 1'b0);
        plane_q[slot][1] <= header_plane(tile.format, header, 1'b1);
        one_plane_q[slot] <= code == CODE_ONE_PLANE;
        stencil_q[slot] <= is_d16(tile.format) ? '0 : header[2+:STENCIL_W];
        header_bad_q[slot] <= (tile.state != TSTATE_C41 && tile.state != TSTATE_C21) ||
            tile.format == FMT_RSVD || (4'd1 << tile.samples_log2) > 4'(MSAA_MAX) ||
            (header & ~used_mask) != '0 || (tile.state == TSTATE_C41 && code != CODE_ONE_PLANE) ||
            (tile.state == TSTATE_C21 && code != CODE_ONE_PLANE && code != CODE_TWO_PLANES);
      end
      // A one-plane 2:1 block leaves the second plane zero
      if (setup_active_q[slot] && step_q == 3'd1 && tile.state == TSTATE_C21 && one_plane_q[slot] &&
          plane_q[slot][1] != '0) begin
        header_bad_q[slot] <= 1'b1;
      end
    end

    for (genvar plane = 0; plane < 2; plane++) begin : g_plane
      wz_codec_plane_tab u_tab (
          .clk             (clk),
          .rst_n           (rst_n),
          .tab_load        (setup_active_q[slot] && step_q == 3'd1),
          .tab_samples_log2(tile.samples_log2),
          .tab_gx          (plane_q[slot][plane].gx),
          .tab_gy          (plane_q[slot][plane].gy),
          .tab_x           (tab_x[slot][plane]),
          .tab_y           (tab_y[slot][plane]),
          .tab_s           (tab_s[slot][plane]),
          .tab_done        (tab_done[slot][plane])
      );
    end
  end

  // ===========================================================================
  // Read side: control
  // ===========================================================================

  // Output transfers carry four raw beats (two lines), except the one-line stencil plane
  // of a 1x tile
  function automatic logic [CODEC_BEATS_W-1:0] out_groups(input wz_format_e format,
                                                          input logic [1:0] samples_log2);
    return (depth_beats(format, samples_log2) >> 2) +
        ((stencil_beats(format, samples_log2) + CODEC_BEATS_W'(3)) >> 2);
  endfunction

  wz_codec_dec_tile_t                          emit_tile;
  logic               [   CODEC_BEATS_W-1:0]   emit_depth_groups;
  logic               [   CODEC_BEATS_W-1:0]   emit_out_groups;
  logic                                        emit_active_q;
  logic               [   CODEC_BEATS_W-1:0]   pass_beats;
  logic               [   CODEC_BEATS_W-1:0]   out_count_q;
  logic                                        emit_start;
  logic                                        advance;
  logic                                        buf_read;
  logic                                        read_last;
  logic                                        read_ok;
  logic               [     CODEC_BEATS_W:0]   need_beats;
  logic                                        out_valid_q;
  wz_codec_dec_lines_t                         out_lines_q;
  logic                                        pass_last;
  logic                                        pass_early;
  logic                                        pass_group_end;
  logic                                        pad_group_end;
  logic               [     HoldBeats-1:0][AXI_DATA_W-1:0] pass_hold_q;
  logic               [     HoldBeats-1:0][AXI_DATA_W-1:0] pass_data;
  wz_format_e                                  pass_format_q;
  logic               [                 1:0]   pass_samples_log2_q;

  assign emit_tile = tile_q[read_slot_q];
  assign emit_depth_groups = depth_beats(emit_tile.format, emit_tile.samples_log2) >> 2;
  assign emit_out_groups = out_groups(emit_tile.format, emit_tile.samples_log2);
  assign pass_beats = block_beats(pass_format_q, pass_samples_log2_q, TSTATE_RAW);
  assign advance = !out_valid_q || codec_cache_dec_ready;
  assign emit_start = read_state_q == RD_IDLE && !emit_active_q && setup_done_q[read_slot_q];
  assign buf_read = advance && emit_active_q && read_ok;
  assign read_last = out_count_q == emit_out_groups - 1'b1;

  // Expansion follows the block in. A transfer reads its row once that row is written,
  // and the last one waits for the whole block, whose length decides the verdict.
  assign need_beats = (emit_tile.state == TSTATE_C41) ? (CODEC_BEATS_W + 1)'(out_count_q | 1'b1) + 1'b1 :
      {out_count_q, 1'b1} + 1'b1;
  assign read_ok = slot_full_q[read_slot_q] || (!read_last && out_count_q < emit_depth_groups &&
                                                (CODEC_BEATS_W + 1)'(count_q[read_slot_q]) >= need_beats);

  // A slot is freed at its last row read
  assign slot_release = buf_read && read_last;
  assign release_slot = read_slot_q;

  // Raw tiles pass straight through once every earlier block has left, gathered into
  // transfers of two lines
  assign pass_take = (read_state_q == RD_PASS && advance) || read_state_q == RD_DROP;
  assign pass_last = out_count_q == pass_beats - 1'b1;
  assign pass_early = cache_codec_dec_beat.last && !pass_last;
  assign pass_group_end = out_count_q[1:0] == 2'd3 || pass_last;
  assign pad_group_end = out_count_q[1:0] == 2'd3 || out_count_q == pass_beats - 1'b1;

  always_comb begin
    pass_data = pass_hold_q;
    pass_data[out_count_q[1:0]] = (read_state_q == RD_PASS) ? cache_codec_dec_beat.data : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q  <= RD_IDLE;
      read_slot_q   <= 1'b0;
      emit_active_q <= 1'b0;
      setup_done_q  <= '0;
      out_count_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (setup_end[slot]) begin
          setup_done_q[slot] <= 1'b1;
        end
      end
      if (slot_release) begin
        setup_done_q[release_slot] <= 1'b0;
      end
      if (emit_start) begin
        emit_active_q <= 1'b1;
        out_count_q   <= '0;
      end else if (buf_read) begin
        out_count_q <= out_count_q + 1'b1;
        // The next slot follows without a gap when its setup is already done
        if (read_last) begin
          emit_active_q <= setup_done_q[!read_slot_q];
          out_count_q   <= '0;
          read_slot_q   <= !read_slot_q;
        end
      end
      case (read_state_q)
        RD_IDLE: begin
          if (!emit_active_q && slot_busy_q == '0 && pipe_valid_q == '0 && cache_codec_dec_valid && in_raw &&
              in_count_q == '0) begin
            read_state_q <= RD_PASS;
            out_count_q  <= '0;
          end
        end
        RD_PASS: begin
          if (in_fire) begin
            out_count_q <= out_count_q + 1'b1;
            if (pass_last) begin
              read_state_q <= cache_codec_dec_beat.last ? RD_IDLE : RD_DROP;
            end else if (pass_early) begin
              read_state_q <= RD_PAD;
            end
          end
        end
        RD_PAD: begin
          if (advance) begin
            out_count_q <= out_count_q + 1'b1;
            if (out_count_q == pass_beats - 1'b1) begin
              read_state_q <= RD_IDLE;
            end
          end
        end
        RD_DROP: begin
          if (in_fire && cache_codec_dec_beat.last) begin
            read_state_q <= RD_IDLE;
          end
        end
        default: read_state_q <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_state_q == RD_IDLE) begin
      pass_format_q       <= cache_codec_dec_tile.format;
      pass_samples_log2_q <= cache_codec_dec_tile.samples_log2;
    end
    if ((read_state_q == RD_PASS && in_fire) || (read_state_q == RD_PAD && advance)) begin
      pass_hold_q <= pass_data;
    end
  end

  // ===========================================================================
  // Block buffer: the fields of two block beats per row, so a 2:1 transfer reads one row
  // ===========================================================================

  logic [BlockRowW-1:0]    read_row;
  logic [   2*FIELD_W-1:0] buf_wdata;
  logic [   2*FIELD_W-1:0] buf_rdata;
  logic                    buf_single;
  logic                    buf_double;
  logic [     FIELD_W-1:0] even_beat_q;

  assign read_row = (out_count_q >= emit_depth_groups) ? '0 :
      (emit_tile.state == TSTATE_C41) ? BlockRowW'(out_count_q >> 1) : BlockRowW'(out_count_q);
  assign buf_wdata = i1_beat_q[0] ? {i1_data_q[FIELD_W-1:0], even_beat_q} : {FIELD_W'(0), i1_data_q[FIELD_W-1:0]};

  always_ff @(posedge clk) begin
    if (i1_valid_q && !i1_beat_q[0]) begin
      even_beat_q <= i1_data_q[FIELD_W-1:0];
    end
  end

  wz_codec_buf #(
      .DEPTH(BufDepth),
      .WIDTH(2 * FIELD_W)
  ) u_buf (
      .clk       (clk),
      .buf_write (i1_valid_q && i1_beat_q < CODEC_BEATS_W'(SlotBeats) && (i1_beat_q[0] || i1_last_q)),
      .buf_waddr (buf_addr(i1_slot_q, BlockRowW'(i1_beat_q >> 1))),
      .buf_wdata (buf_wdata),
      .buf_read  (buf_read),
      .buf_raddr (buf_addr(read_slot_q, read_row)),
      .buf_rdata (buf_rdata),
      .buf_single(buf_single),
      .buf_double(buf_double)
  );

  logic      [             5:2] pipe_error_q;
  logic      [   2*FIELD_W-1:0] block_q;
  read_tag_t                    read_tag;

  assign read_tag.slot       = read_slot_q;
  assign read_tag.last       = read_last;
  assign read_tag.beat       = out_count_q;
  assign read_tag.tile       = emit_tile;
  assign read_tag.stencil    = stencil_q[read_slot_q];
  assign read_tag.header_bad = header_bad_q[read_slot_q];
  assign read_tag.length_bad = count_q[read_slot_q] != block_beats(emit_tile.format, emit_tile.samples_log2,
                                                                   emit_tile.state) || chunk_rsvd_q[read_slot_q];

  // A 4:1 row is read for two transfers, so its correction is counted at its first read
  wz_codec_dec_tile_t p1_tile;
  logic               p1_first_read;

  assign p1_tile = pipe_tag_q[1].tile;
  assign p1_first_read = (pipe_tag_q[1].beat < (depth_beats(p1_tile.format, p1_tile.samples_log2) >> 2)) &&
      ((p1_tile.state == TSTATE_C41) ? !pipe_tag_q[1].beat[0] : 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_dec_corrected <= 1'b0;
    end else begin
      codec_cache_dec_corrected <= 1'b0;
      if (advance) begin
        pipe_valid_q              <= {pipe_valid_q[4:1], buf_read};
        codec_cache_dec_corrected <= pipe_valid_q[1] && buf_single && p1_first_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pipe_tag_q[1]   <= read_tag;
      block_q         <= buf_rdata;
      pipe_error_q[2] <= buf_double;
      for (int unsigned stage = 2; stage <= 5; stage++) begin
        pipe_tag_q[stage] <= pipe_tag_q[stage-1];
      end
      for (int unsigned stage = 3; stage <= 5; stage++) begin
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Read side: fields and reconstruction per lane, four raw beats at once
  // ===========================================================================

  wz_codec_dec_tile_t                          p2_tile;
  logic                                        p2_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // only the format is needed at the last stage
  wz_codec_dec_tile_t                          p5_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [ GroupLanes-1:0]        select_bad_q;
  logic               [ GroupLanes-1:0]        residual_bad_q;
  logic               [ GroupLanes-1:0]        value_bad;
  logic               [     PRED_W-1:0]        value_q       [GroupLanes];
  logic                                        stencil_group_q;
  logic                                        stencil_pair_q;

  // A slot's tile record holds still until the slot is freed by its last transfer
  assign p2_slot = pipe_tag_q[2].slot;
  assign p2_tile = pipe_tag_q[2].tile;
  assign p5_tile = pipe_tag_q[5].tile;

  for (genvar part = 0; part < HoldBeats; part++) begin : g_part
    logic [CODEC_BEATS_W-1:0] raw_beat;
    logic [    SLICE21_W-1:0] slice;

    // A 4:1 block beat expands to four raw beats, a 2:1 block beat to two
    assign raw_beat = {pipe_tag_q[2].beat[CODEC_BEATS_W-3:0], 2'(part)};

    always_comb begin
      if (p2_tile.state == TSTATE_C41) begin
        slice = SLICE21_W'(pipe_tag_q[2].beat[0] ? block_q[FIELD_W+SLICE41_W*part+:SLICE41_W] :
                                                   block_q[SLICE41_W*part+:SLICE41_W]);
      end else begin
        slice = block_q[FIELD_W*(part/2)+SLICE21_W*(part%2)+:SLICE21_W];
      end
    end

    for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
      localparam int unsigned Index = part * SAMPLE_LANES + lane;

      logic        [ SAMPLE_IDX_W-1:0] sample;
      logic        [              5:0] pixel;
      logic        [              2:0] slot;
      logic                            select;
      logic signed [        RES_W-1:0] residual;
      logic                            reserved;
      eval_t                           save;
      eval_t                           carry;
      eval_t                           save_q;
      eval_t                           carry_q;
      logic        [         HALF_W:0] low;
      logic        [       HALF_W-1:0] low_q;
      logic                            low_carry_q;
      logic        [EVAL_W-HALF_W-1:0] save_high_q;
      logic        [EVAL_W-HALF_W-1:0] carry_high_q;

      assign sample = lane_sample(p2_tile.format, raw_beat, 4'(lane));
      assign pixel  = sample_pixel(sample, p2_tile.samples_log2);
      assign slot   = sample_slot(sample[2:0], p2_tile.samples_log2);

      // Field of this lane: residual alone at 4:1, residual over selector at 2:1
      always_comb begin
        select   = 1'b0;
        residual = '0;
        reserved = 1'b0;
        if (p2_tile.state == TSTATE_C41 && is_d16(p2_tile.format)) begin
          residual = RES_W'(signed'(slice[D16_RES41*lane+:D16_RES41]));
          reserved = slice[D16_RES41*lane+:D16_RES41] == 3'b100;
        end else if (p2_tile.state == TSTATE_C41 && lane < WORD_LANES) begin
          residual = RES_W'(signed'(slice[W32_RES41*(lane%WORD_LANES)+:W32_RES41]));
          reserved = slice[W32_RES41*(lane%WORD_LANES)+:W32_RES41] == 6'b10_0000;
        end else if (is_d16(p2_tile.format)) begin
          select   = slice[(D16_RES21+1)*lane];
          residual = RES_W'(signed'(slice[(D16_RES21+1)*lane+1+:D16_RES21]));
          reserved = slice[(D16_RES21+1)*lane+1+:D16_RES21] == 5'b1_0000;
        end else if (lane < WORD_LANES) begin
          select   = slice[(W32_RES21+1)*(lane%WORD_LANES)];
          residual = RES_W'(signed'(slice[(W32_RES21+1)*(lane%WORD_LANES)+1+:W32_RES21]));
          reserved = slice[(W32_RES21+1)*(lane%WORD_LANES)+1+:W32_RES21] == 11'b100_0000_0000;
        end
      end

      // Base, three table terms and the residual reduced to two words
      always_comb begin
        eval_t s1;
        eval_t c1;
        eval_t s2;
        eval_t c2;
        {s1, c1} = carry_save(
          EVAL_W'(plane_q[p2_slot][select].base),
          tab_x[p2_slot][select][morton_x(
            pixel
          )],
          tab_y[p2_slot][select][morton_y(
            pixel)]
        );
        {s2, c2} = carry_save(s1, c1, tab_s[p2_slot][select][slot]);
        {save, carry} = carry_save(s2, c2, EVAL_W'(residual) <<< FRAC_W);
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          save_q <= save;
          carry_q <= carry;
          residual_bad_q[Index] <= reserved;
          select_bad_q[Index] <= select && one_plane_q[p2_slot];
        end
      end

      // The 44-bit add takes two stages, low half first
      assign low = (HALF_W + 1)'(save_q[HALF_W-1:0]) + (HALF_W + 1)'(carry_q[HALF_W-1:0]);

      always_ff @(posedge clk) begin
        if (advance) begin
          low_q <= low[HALF_W-1:0];
          low_carry_q <= low[HALF_W];
          save_high_q <= save_q[EVAL_W-1:HALF_W];
          carry_high_q <= carry_q[EVAL_W-1:HALF_W];
          value_q[Index] <= PRED_W'(signed'({save_high_q + carry_high_q + (EVAL_W - HALF_W)'(low_carry_q), low_q}) >>>
                                    FRAC_W);
        end
      end

      assign value_bad[Index] = value_q[Index][PRED_W-1] || (value_q[Index] > PRED_W'(value_max(
          p5_tile.format
      )));
    end
  end

  logic [       GroupLanes-1:0] lane_bad_q;
  logic [       GroupLanes-1:0] lane_bad_early_q;
  logic                         reject_acc_q;
  logic                         error_acc_q;
  logic [HoldBeats*AXI_DATA_W-1:0] words;
  logic [       GroupLanes-1:0] lane_used;
  wz_format_e                   p4_format;
  logic [                  1:0] p4_samples_log2;

  assign p4_format       = pipe_tag_q[4].tile.format;
  assign p4_samples_log2 = pipe_tag_q[4].tile.samples_log2;

  always_ff @(posedge clk) begin
    if (advance) begin
      lane_bad_early_q <= select_bad_q | residual_bad_q;
      lane_bad_q <= lane_bad_early_q;
      stencil_group_q <= pipe_tag_q[4].beat >= (depth_beats(p4_format, p4_samples_log2) >> 2);
      stencil_pair_q <= p4_samples_log2 != 2'd0;
    end
  end

  // Raw words of the transfer, and the lanes that count for the checks
  always_comb begin
    words = '0;
    lane_used = '0;
    if (stencil_group_q) begin
      words = {(HoldBeats * AXI_DATA_W / STENCIL_W) {pipe_tag_q[5].stencil}};
    end else if (is_d16(p5_tile.format)) begin
      lane_used = '1;
      for (int unsigned j = 0; j < GroupLanes; j++) begin
        words[16*j+:16] = value_q[j][15:0];
      end
    end else begin
      for (int unsigned part = 0; part < HoldBeats; part++) begin
        for (int unsigned j = 0; j < WORD_LANES; j++) begin
          lane_used[part*SAMPLE_LANES+j] = 1'b1;
          words[part*AXI_DATA_W+32*j+:32] = (p5_tile.format == FMT_D24S8) ?
              {value_q[part*SAMPLE_LANES+j][23:0], pipe_tag_q[5].stencil} : value_q[part*SAMPLE_LANES+j][31:0];
        end
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic beat_reject;
  logic beat_error;

  // Verdicts start again at the first transfer of each tile
  assign beat_reject = pipe_tag_q[5].header_bad || (pipe_tag_q[5].last && pipe_tag_q[5].length_bad) ||
      |((value_bad | lane_bad_q) & lane_used);
  assign beat_error  = pipe_error_q[5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      reject_acc_q <= 1'b0;
      error_acc_q  <= 1'b0;
    end else begin
      if (advance && pipe_valid_q[5]) begin
        reject_acc_q <= (pipe_tag_q[5].beat != '0 && reject_acc_q) || beat_reject;
        error_acc_q  <= (pipe_tag_q[5].beat != '0 && error_acc_q) || beat_error;
      end
      if (advance) begin
        out_valid_q <= pipe_valid_q[5] || (read_state_q == RD_PASS && in_fire && pass_group_end) ||
            (read_state_q == RD_PAD && pad_group_end);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (read_state_q == RD_PASS) begin
        out_lines_q.data          <= pass_data;
        out_lines_q.pair          <= out_count_q[1];
        out_lines_q.stencil_plane <= out_count_q >= depth_beats(pass_format_q, pass_samples_log2_q);
        out_lines_q.last          <= pass_last;
        out_lines_q.reject        <= pass_last && !cache_codec_dec_beat.last;
        out_lines_q.error         <= 1'b0;
      end else if (read_state_q == RD_PAD) begin
        out_lines_q.data          <= pass_data;
        out_lines_q.pair          <= out_count_q[1];
        out_lines_q.stencil_plane <= out_count_q >= depth_beats(pass_format_q, pass_samples_log2_q);
        out_lines_q.last          <= out_count_q == pass_beats - 1'b1;
        out_lines_q.reject        <= 1'b1;
        out_lines_q.error         <= 1'b0;
      end else begin
        out_lines_q.data          <= words;
        out_lines_q.pair          <= !stencil_group_q || stencil_pair_q;
        out_lines_q.stencil_plane <= stencil_group_q;
        out_lines_q.last          <= pipe_tag_q[5].last;
        out_lines_q.reject        <= (pipe_tag_q[5].beat != '0 && reject_acc_q) || beat_reject;
        out_lines_q.error         <= (pipe_tag_q[5].beat != '0 && error_acc_q) || beat_error;
      end
    end
  end

  assign codec_cache_dec_valid = out_valid_q;
  assign codec_cache_dec_lines = out_lines_q;
  assign codec_dec_idle = read_state_q == RD_IDLE && slot_busy_q == '0 && in_count_q == '0 && !out_valid_q &&
      setup_active_q == '0 && !emit_active_q && pipe_valid_q == '0;

endmodule
