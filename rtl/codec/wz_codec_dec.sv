// =============================================================================
// wz_codec_dec.sv : Tile decoder with block checker
// =============================================================================

module wz_codec_dec
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                cache_codec_dec_valid,
    output logic                cache_codec_dec_ready,
    input  wz_codec_dec_tile_t  cache_codec_dec_tile,
    input  wz_codec_beat_t      cache_codec_dec_beat,
    output logic                codec_cache_dec_valid,
    input  logic                codec_cache_dec_ready,
    output wz_codec_dec_lines_t codec_cache_dec_lines,
    output logic                codec_cache_dec_corrected,
    output logic                codec_dec_idle
);

  // Largest block is 2:1 of a 32-bit tile at the sample ceiling, two block beats a row
  localparam int unsigned SlotBeats = 4 * MSAA_MAX;
  localparam int unsigned SlotRows = SlotBeats / 2;
  localparam int unsigned BufDepth = 2 * SlotRows;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned HoldBeats = CODEC_LINES * BEATS_PER_LINE;
  localparam int unsigned GroupLanes = HoldBeats * SAMPLE_LANES;
  localparam int unsigned Blocks = 4;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned Stages = 6;

  // A D16 plane sum stays within 28 bits (26-bit base, 18-bit slopes over 127 sixteenths of a
  // pixel), so the lanes that only D16 uses keep that many bits of the 44-bit sum
  localparam int unsigned D16EvalW = 28;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_PASS,
    RD_PAD,
    RD_DROP
  } read_state_e;

  // Per-transfer context carried down the read pipeline, because a block record is freed
  // at its last read and the next block can then take it over
  typedef struct packed {
    logic                     last;
    logic [CODEC_BEATS_W-1:0] beat;
    wz_codec_dec_tile_t       tile;
    logic [STENCIL_W-1:0]     stencil;
    logic                     one_plane;
    logic                     header_bad;
    logic                     length_bad;
  } read_tag_t;

  // Slopes of both planes, needed up to the lane stage
  typedef struct packed {
    logic signed [1:0][SLOPE_W-1:0] gx;
    logic signed [1:0][SLOPE_W-1:0] gy;
  } slopes_t;

  // Stage valid bits: p1 buffer data corrected, p2 transfer sums, p3 lane sums, p4 low
  // half, p5 value, p6 checks
  logic      [Stages:1] pipe_valid_q;
  read_tag_t [Stages:1] pipe_tag_q;

  function automatic logic [BufAddrW-1:0] block_rows(input wz_codec_dec_tile_t tile);
    logic [CODEC_BEATS_W-1:0] beats;
    beats = block_beats(tile.format, tile.samples_log2, tile.state);
    if (beats == '0) return BufAddrW'(1);
    if (32'(beats) >= SlotBeats) return BufAddrW'(SlotRows);
    return BufAddrW'((beats + 1'b1) >> 1);
  endfunction

  // Beats a block needs before its first transfer: the header chunks that hold its plane
  // fields, and for a stencil plane one more than its transfers, so that a C21 block with a
  // stencil plane leaves within as many cycles as it has beats
  function automatic logic [CODEC_BEATS_W-1:0] first_beats(input wz_codec_dec_tile_t tile);
    logic [CODEC_BEATS_W-1:0] chunks;
    logic [CODEC_BEATS_W-1:0] stencil_groups;
    chunks = CODEC_BEATS_W'((header_used(tile.format, tile.state) + CHUNK_W - 1) / CHUNK_W);
    stencil_groups = (stencil_beats(tile.format, tile.samples_log2) + CODEC_BEATS_W'(3)) >> 2;
    if (stencil_groups != '0 && stencil_groups + 1'b1 > chunks) return stencil_groups + 1'b1;
    return chunks;
  endfunction

  function automatic eval_t widen(input logic signed [SLOPE_W-1:0] slope);
    return EVAL_W'(slope);
  endfunction

  // ===========================================================================
  // Input side: block beats into the row ring, header chunks into the block record
  // ===========================================================================

  logic                                   in_fire;
  logic                                   running_q;
  logic                                   in_raw;
  logic                                   in_start;
  logic               [     BufAddrW-1:0] in_rows;
  logic                                   in_room;
  logic               [CODEC_BEATS_W-1:0] in_count_q;
  logic               [       BlockW-1:0] in_block_q;
  logic               [     BufAddrW-1:0] in_row_q;
  logic               [     BufAddrW-1:0] in_block_row_q;
  logic               [     BufAddrW-1:0] in_block_rows_q;
  logic               [       BufAddrW:0] rows_used_q;
  logic                                   pass_take;
  logic                                   release_block;
  logic               [       BlockW-1:0] release_index;
  logic               [     BufAddrW-1:0] release_rows;

  logic                                   i1_valid_q;
  logic               [       BlockW-1:0] i1_block_q;
  logic                                   i1_last_q;
  logic               [CODEC_BEATS_W-1:0] i1_beat_q;
  logic               [   AXI_DATA_W-1:0] i1_data_q;
  logic               [     BufAddrW-1:0] i1_row_q;
  logic               [     BufAddrW-1:0] i1_rows_q;
  wz_codec_dec_tile_t                     i1_tile_q;

  logic               [       Blocks-1:0] block_valid_q;
  logic               [       Blocks-1:0] block_full_q;
  wz_codec_dec_tile_t                     tile_q          [Blocks];
  logic               [     HEADER_W-1:0] header_q        [Blocks];
  logic               [CODEC_BEATS_W-1:0] count_q         [Blocks];
  logic                                   chunk_rsvd_q    [Blocks];
  logic               [     BufAddrW-1:0] row_q           [Blocks];
  logic               [     BufAddrW-1:0] rows_q          [Blocks];

  assign in_raw = cache_codec_dec_tile.state == TSTATE_RAW;

  // The port stays closed until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // A block enters once a record and the rows of its declared length are free
  assign in_rows = block_rows(cache_codec_dec_tile);
  assign in_room = !block_valid_q[in_block_q] && (rows_used_q + (BufAddrW + 1)'(in_rows)) <= (BufAddrW + 1)'(BufDepth);
  assign cache_codec_dec_ready = running_q && (in_raw ? pass_take : (in_count_q != '0 || in_room));
  assign in_fire = cache_codec_dec_valid && cache_codec_dec_ready;
  assign in_start = in_fire && !in_raw && in_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q  <= '0;
      in_block_q  <= '0;
      in_row_q    <= '0;
      rows_used_q <= '0;
      i1_valid_q  <= 1'b0;
    end else begin
      i1_valid_q <= in_fire && !in_raw;
      if (in_fire) begin
        in_count_q <= cache_codec_dec_beat.last ? '0 : in_count_q + 1'b1;
        if (cache_codec_dec_beat.last && !in_raw) begin
          in_block_q <= in_block_q + 1'b1;
        end
      end
      if (in_start) begin
        in_row_q <= in_row_q + in_rows;
      end
      rows_used_q <= rows_used_q + (in_start ? (BufAddrW + 1)'(in_rows) : '0) -
          (release_block ? (BufAddrW + 1)'(release_rows) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) begin
      in_block_row_q  <= in_row_q;
      in_block_rows_q <= in_rows;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !in_raw) begin
      i1_block_q <= in_block_q;
      i1_last_q  <= cache_codec_dec_beat.last;
      i1_beat_q  <= in_count_q;
      i1_data_q  <= cache_codec_dec_beat.data;
      i1_tile_q  <= cache_codec_dec_tile;
      i1_row_q   <= in_start ? in_row_q : in_block_row_q;
      i1_rows_q  <= in_start ? in_rows : in_block_rows_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) begin
      row_q[in_block_q]  <= in_row_q;
      rows_q[in_block_q] <= in_rows;
    end
    if (i1_valid_q) begin
      if (i1_beat_q == '0) begin
        tile_q[i1_block_q]       <= i1_tile_q;
        header_q[i1_block_q]     <= HEADER_W'(i1_data_q[AXI_DATA_W-1:FIELD_W]);
        chunk_rsvd_q[i1_block_q] <= 1'b0;
      end else if (i1_beat_q < CODEC_BEATS_W'(HEADER_CHUNKS)) begin
        header_q[i1_block_q][CHUNK_W*i1_beat_q[1:0]+:CHUNK_W] <= i1_data_q[AXI_DATA_W-1:FIELD_W];
      end else if (i1_data_q[AXI_DATA_W-1:FIELD_W] != '0) begin
        chunk_rsvd_q[i1_block_q] <= 1'b1;
      end
    end
  end

  // Beat count and completion restart at zero when the record is freed, so a record
  // taken again reads as empty until its first beat is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= '0;
      block_full_q  <= '0;
      count_q       <= '{default: '0};
    end else begin
      for (int unsigned block = 0; block < Blocks; block++) begin
        if (in_start && in_block_q == BlockW'(block)) begin
          block_valid_q[block] <= 1'b1;
        end else if (release_block && release_index == BlockW'(block)) begin
          block_valid_q[block] <= 1'b0;
        end
        if (i1_valid_q && i1_block_q == BlockW'(block)) begin
          count_q[block]      <= i1_beat_q + 1'b1;
          block_full_q[block] <= i1_last_q;
        end else if (release_block && release_index == BlockW'(block)) begin
          count_q[block]      <= '0;
          block_full_q[block] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Read side: control
  // ===========================================================================

  // Output transfers carry four raw beats (two lines), except the one-line stencil plane
  // of a 1x tile
  function automatic logic [CODEC_BEATS_W-1:0] out_groups(input wz_format_e format, input logic [1:0] samples_log2);
    return (depth_beats(format, samples_log2) >> 2) + ((stencil_beats(format, samples_log2) + CODEC_BEATS_W'(3)) >> 2);
  endfunction

  logic                [       BlockW-1:0]                 read_block_q;
  wz_codec_dec_tile_t                                      read_tile;
  logic                [CODEC_BEATS_W-1:0]                 read_depth_groups;
  logic                [CODEC_BEATS_W-1:0]                 read_count_q;
  logic                                                    read_last;
  logic                                                    read_ok;
  logic                                                    header_in;
  logic                [  CODEC_BEATS_W:0]                 need_beats;
  logic                                                    buf_read;
  logic                                                    advance;
  read_state_e                                             read_state_q;
  logic                [CODEC_BEATS_W-1:0]                 out_count_q;
  logic                                                    out_valid_q;
  wz_codec_dec_lines_t                                     out_lines_q;
  logic                [CODEC_BEATS_W-1:0]                 pass_beats;
  logic                                                    pass_last;
  logic                                                    pass_early;
  logic                                                    pass_group_end;
  logic                                                    pad_group_end;
  logic                [    HoldBeats-1:0][AXI_DATA_W-1:0] pass_hold_q;
  logic                [    HoldBeats-1:0][AXI_DATA_W-1:0] pass_data;
  wz_format_e                                              pass_format_q;
  logic                [              1:0]                 pass_samples_log2_q;

  assign read_tile = tile_q[read_block_q];
  assign read_depth_groups = depth_beats(read_tile.format, read_tile.samples_log2) >> 2;
  assign read_last = read_count_q == out_groups(read_tile.format, read_tile.samples_log2) - 1'b1;
  assign advance = !out_valid_q || codec_cache_dec_ready;
  assign header_in = block_full_q[read_block_q] || count_q[read_block_q] >= first_beats(read_tile);

  // Expansion follows the block in. A transfer reads its row once that row and the plane
  // fields are written, and the last one waits for the whole block, whose length decides the
  // verdict. Header chunks still to come read as zero, and the later transfers check them.
  assign need_beats = (read_tile.state == TSTATE_C41) ? (CODEC_BEATS_W + 1)'(read_count_q | 1'b1) + 1'b1 :
      {read_count_q, 1'b1} + 1'b1;
  assign read_ok = block_valid_q[read_block_q] &&
      (block_full_q[read_block_q] || (!read_last && header_in && read_count_q < read_depth_groups &&
                                      (CODEC_BEATS_W + 1)'(count_q[read_block_q]) >= need_beats));
  assign buf_read = advance && read_state_q == RD_IDLE && read_ok;

  // A record and its rows are freed at the block's last row read
  assign release_block = buf_read && read_last;
  assign release_index = read_block_q;
  assign release_rows = rows_q[read_block_q];

  // Raw tiles pass straight through once every earlier block has left, gathered into
  // transfers of two lines
  assign pass_beats = block_beats(pass_format_q, pass_samples_log2_q, TSTATE_RAW);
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
      read_block_q <= '0;
      read_count_q <= '0;
    end else if (buf_read) begin
      read_count_q <= read_last ? '0 : read_count_q + 1'b1;
      if (read_last) begin
        read_block_q <= read_block_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= RD_IDLE;
      out_count_q  <= '0;
    end else begin
      case (read_state_q)
        RD_IDLE: begin
          if (block_valid_q == '0 && pipe_valid_q == '0 && cache_codec_dec_valid && in_raw && in_count_q == '0) begin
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

  logic [ BufAddrW-1:0] read_row;
  logic [2*FIELD_W-1:0] buf_wdata;
  logic [2*FIELD_W-1:0] buf_rdata;
  logic                 buf_single;
  logic                 buf_double;
  logic [  FIELD_W-1:0] even_beat_q;

  assign read_row = row_q[read_block_q] + ((read_count_q >= read_depth_groups) ? '0 :
      (read_tile.state == TSTATE_C41) ? BufAddrW'(read_count_q >> 1) : BufAddrW'(read_count_q));
  assign buf_wdata = i1_beat_q[0] ? {i1_data_q[FIELD_W-1:0], even_beat_q} : {FIELD_W'(0), i1_data_q[FIELD_W-1:0]};

  always_ff @(posedge clk) begin
    if (i1_valid_q && !i1_beat_q[0]) begin
      even_beat_q <= i1_data_q[FIELD_W-1:0];
    end
  end

  // Beats past the declared length are counted for the verdict but not written
  wz_codec_buf #(
      .DEPTH(BufDepth),
      .WIDTH(2 * FIELD_W)
  ) u_buf (
      .clk       (clk),
      .buf_write (i1_valid_q && (i1_beat_q >> 1) < CODEC_BEATS_W'(i1_rows_q) && (i1_beat_q[0] || i1_last_q)),
      .buf_waddr (i1_row_q + BufAddrW'(i1_beat_q >> 1)),
      .buf_wdata (buf_wdata),
      .buf_read  (buf_read),
      .buf_raddr (read_row),
      .buf_rdata (buf_rdata),
      .buf_single(buf_single),
      .buf_double(buf_double)
  );

  // ===========================================================================
  // Read side: header checks and transfer sums, from the block record
  // ===========================================================================

  logic            [    HEADER_W-1:0] header;
  wz_format_e                         header_format;
  logic            [             1:0] code;
  logic            [    HEADER_W-1:0] used_mask;
  wz_codec_plane_t                    plane         [2];
  read_tag_t                          read_tag;
  logic            [SAMPLE_IDX_W-1:0] first_sample;
  logic            [             5:0] first_pixel;
  logic            [             2:0] first_x;
  logic            [             2:0] first_y;
  eval_t                              part_save     [2] [TAB_ENTRIES+1];
  eval_t                              part_carry    [2] [TAB_ENTRIES+1];
  slopes_t                            slopes;

  assign header = header_q[read_block_q];
  assign header_format = read_tile.format;
  assign code = header[1:0];
  assign used_mask = (HEADER_W'(1) << header_used(header_format, read_tile.state)) - 1'b1;
  assign plane[0] = header_plane(header_format, header, 1'b0);
  assign plane[1] = header_plane(header_format, header, 1'b1);

  assign read_tag.last = read_last;
  assign read_tag.beat = read_count_q;
  assign read_tag.tile = read_tile;
  assign read_tag.stencil = is_d16(header_format) ? '0 : header[2+:STENCIL_W];
  assign read_tag.one_plane = code == CODE_ONE_PLANE;
  // A one-plane 2:1 block leaves the second plane zero
  assign read_tag.header_bad = (read_tile.state != TSTATE_C41 && read_tile.state != TSTATE_C21) ||
      header_format == FMT_RSVD || (4'd1 << read_tile.samples_log2) > 4'(MSAA_MAX) ||
      (header & ~used_mask) != '0 || (read_tile.state == TSTATE_C41 && code != CODE_ONE_PLANE) ||
      (read_tile.state == TSTATE_C21 && code != CODE_ONE_PLANE && code != CODE_TWO_PLANES) ||
      (read_tile.state == TSTATE_C21 && code == CODE_ONE_PLANE && plane[1] != '0);
  assign read_tag.length_bad = count_q[read_block_q] != block_beats(
      header_format, read_tile.samples_log2, read_tile.state
  ) || chunk_rsvd_q[read_block_q];

  // The transfer's first pixel and the lane part of a pixel have no bit in common, so a
  // sample's plane sum is the transfer part plus the lane part
  assign first_sample = lane_sample(header_format, {read_count_q[CODEC_BEATS_W-3:0], 2'd0}, 4'd0);
  assign first_pixel = sample_pixel(first_sample, read_tile.samples_log2);
  assign first_x = morton_x(first_pixel);
  assign first_y = morton_y(first_pixel);

  for (genvar k = 0; k < 2; k++) begin : g_transfer_plane
    // Base and the slope multiples of the first pixel, seven words to two
    always_comb begin
      eval_t s1;
      eval_t c1;
      eval_t s2;
      eval_t c2;
      eval_t s3;
      eval_t c3;
      eval_t s4;
      eval_t c4;
      {s1, c1} = carry_save(
        EVAL_W'(signed'(plane[k].base)),
        first_x[0] ? widen(
          plane[k].gx
        ) <<< 4 : '0,
        first_x[1] ? widen(
          plane[k].gx) <<< 5 : '0
      );
      {s2, c2} = carry_save(
        first_x[2] ? widen(
          plane[k].gx
        ) <<< 6 : '0,
        first_y[0] ? widen(
          plane[k].gy
        ) <<< 4 : '0,
        first_y[1] ? widen(
          plane[k].gy) <<< 5 : '0
      );
      {s3, c3} = carry_save(s1, c1, s2);
      {s4, c4} = carry_save(s3, c3, c2);
      {part_save[k][TAB_ENTRIES], part_carry[k][TAB_ENTRIES]} =
          carry_save(s4, c4, first_y[2] ? widen(plane[k].gy) <<< 6 : '0);
    end

    // Sample-position term of each slot, eight shifted slopes to two words
    for (genvar entry = 0; entry < TAB_ENTRIES; entry++) begin : g_slot
      always_comb begin
        logic  [3:0] sx;
        logic  [3:0] sy;
        eval_t       term[8];
        eval_t       s1;
        eval_t       c1;
        eval_t       s2;
        eval_t       c2;
        eval_t       s3;
        eval_t       c3;
        eval_t       s4;
        eval_t       c4;
        eval_t       s5;
        eval_t       c5;
        sx = sample_pos_x(read_tile.samples_log2, 3'(entry));
        sy = sample_pos_y(read_tile.samples_log2, 3'(entry));
        for (int unsigned b = 0; b < 4; b++) begin
          term[b]   = sx[b] ? widen(plane[k].gx) <<< b : '0;
          term[4+b] = sy[b] ? widen(plane[k].gy) <<< b : '0;
        end
        {s1, c1} = carry_save(term[0], term[1], term[2]);
        {s2, c2} = carry_save(term[3], term[4], term[5]);
        {s3, c3} = carry_save(s1, c1, s2);
        {s4, c4} = carry_save(c2, term[6], term[7]);
        {s5, c5} = carry_save(s3, c3, s4);
        {part_save[k][entry], part_carry[k][entry]} = carry_save(s5, c5, c4);
      end
    end

    assign slopes.gx[k] = plane[k].gx;
    assign slopes.gy[k] = plane[k].gy;
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // A 4:1 row is read for two transfers, so its correction is counted at its first read
  wz_codec_dec_tile_t                 p1_tile;
  logic                               p1_first_read;
  logic               [     Stages:2] pipe_error_q;
  logic               [2*FIELD_W-1:0] block_q;
  logic               [2*FIELD_W-1:0] block_p3_q;
  slopes_t                            slopes_q      [3:1];

  assign p1_tile = pipe_tag_q[1].tile;
  assign p1_first_read = (pipe_tag_q[1].beat < (depth_beats(
      p1_tile.format, p1_tile.samples_log2
  ) >> 2)) && ((p1_tile.state == TSTATE_C41) ? !pipe_tag_q[1].beat[0] : 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_dec_corrected <= 1'b0;
    end else begin
      codec_cache_dec_corrected <= 1'b0;
      if (advance) begin
        pipe_valid_q              <= {pipe_valid_q[Stages-1:1], buf_read};
        codec_cache_dec_corrected <= pipe_valid_q[1] && buf_single && p1_first_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pipe_tag_q[1]   <= read_tag;
      slopes_q[1]     <= slopes;
      block_q         <= buf_rdata;
      block_p3_q      <= block_q;
      pipe_error_q[2] <= buf_double;
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        pipe_tag_q[stage] <= pipe_tag_q[stage-1];
      end
      for (int unsigned stage = 2; stage <= 3; stage++) begin
        slopes_q[stage] <= slopes_q[stage-1];
      end
      for (int unsigned stage = 3; stage <= Stages; stage++) begin
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // Transfer and slot sums: carry-save words, then the 44-bit add in two halves. Entry
  // TAB_ENTRIES is the transfer sum, the others the slot terms.
  eval_t sum_q[2][TAB_ENTRIES+1];

  for (genvar k = 0; k < 2; k++) begin : g_sum_plane
    for (genvar entry = 0; entry <= TAB_ENTRIES; entry++) begin : g_sum
      eval_t                     save_q;
      eval_t                     carry_q;
      logic  [         HALF_W:0] low;
      logic  [       HALF_W-1:0] low_q;
      logic                      low_carry_q;
      logic  [EVAL_W-HALF_W-1:0] save_high_q;
      logic  [EVAL_W-HALF_W-1:0] carry_high_q;

      assign low = (HALF_W + 1)'(save_q[HALF_W-1:0]) + (HALF_W + 1)'(carry_q[HALF_W-1:0]);

      always_ff @(posedge clk) begin
        if (advance) begin
          save_q          <= part_save[k][entry];
          carry_q         <= part_carry[k][entry];
          low_q           <= low[HALF_W-1:0];
          low_carry_q     <= low[HALF_W];
          save_high_q     <= save_q[EVAL_W-1:HALF_W];
          carry_high_q    <= carry_q[EVAL_W-1:HALF_W];
          sum_q[k][entry] <= {save_high_q + carry_high_q + (EVAL_W - HALF_W)'(low_carry_q), low_q};
        end
      end
    end
  end

  // ===========================================================================
  // Read side: fields and reconstruction per lane, four raw beats at once
  // ===========================================================================

  wz_codec_dec_tile_t                  p3_tile;
  /* verilator lint_off UNUSEDSIGNAL */  // only the format is needed at the last stage
  wz_codec_dec_tile_t                  p6_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [GroupLanes-1:0] select_bad_q;
  logic               [GroupLanes-1:0] residual_bad_q;
  logic               [GroupLanes-1:0] value_bad;
  logic               [    PRED_W-1:0] value_q         [GroupLanes];
  logic                                stencil_group_q;
  logic                                stencil_pair_q;

  assign p3_tile = pipe_tag_q[3].tile;
  assign p6_tile = pipe_tag_q[6].tile;

  for (genvar part = 0; part < HoldBeats; part++) begin : g_part
    logic [SLICE21_W-1:0] slice;

    // A 4:1 block beat expands to four raw beats, a 2:1 block beat to two
    always_comb begin
      if (p3_tile.state == TSTATE_C41) begin
        slice = SLICE21_W'(pipe_tag_q[3].beat[0] ? block_p3_q[FIELD_W+SLICE41_W*part+:SLICE41_W] :
                                                   block_p3_q[SLICE41_W*part+:SLICE41_W]);
      end else begin
        slice = block_p3_q[FIELD_W*(part/2)+SLICE21_W*(part%2)+:SLICE21_W];
      end
    end

    for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
      localparam int unsigned Index = part * SAMPLE_LANES + lane;
      localparam int unsigned LaneW = (lane < WORD_LANES) ? EVAL_W : D16EvalW;

      logic        [             5:0] lane_index;
      logic        [             5:0] lane_pixel;
      logic        [             2:0] lane_x;
      logic        [             2:0] lane_y;
      logic        [             2:0] slot;
      logic                           select;
      logic signed [       RES_W-1:0] residual;
      logic                           reserved;
      eval_t                          gx;
      eval_t                          gy;
      /* verilator lint_off UNUSEDSIGNAL */  // the D16 lanes keep the low bits
      eval_t                          save;
      eval_t                          carry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic        [       LaneW-1:0] save_q;
      logic        [       LaneW-1:0] carry_q;
      logic        [        HALF_W:0] low;
      logic        [      HALF_W-1:0] low_q;
      logic                           low_carry_q;
      logic        [LaneW-HALF_W-1:0] save_high_q;
      logic        [LaneW-HALF_W-1:0] carry_high_q;

      // Lane part of the pixel and the sample slot, fixed by lane, format and sample count
      assign lane_index = is_d16(p3_tile.format) ? 6'(Index) : 6'(part * WORD_LANES + lane % WORD_LANES);
      assign lane_pixel = lane_index >> p3_tile.samples_log2;
      assign lane_x = morton_x(lane_pixel);
      assign lane_y = morton_y(lane_pixel);
      assign slot = sample_slot(lane_index[2:0], p3_tile.samples_log2);

      // Field of this lane: residual alone at 4:1, residual over selector at 2:1
      always_comb begin
        select   = 1'b0;
        residual = '0;
        reserved = 1'b0;
        if (p3_tile.state == TSTATE_C41 && is_d16(p3_tile.format)) begin
          residual = RES_W'(signed'(slice[D16_RES41*lane+:D16_RES41]));
          reserved = slice[D16_RES41*lane+:D16_RES41] == 3'b100;
        end else if (p3_tile.state == TSTATE_C41 && lane < WORD_LANES) begin
          residual = RES_W'(signed'(slice[W32_RES41*(lane%WORD_LANES)+:W32_RES41]));
          reserved = slice[W32_RES41*(lane%WORD_LANES)+:W32_RES41] == 6'b10_0000;
        end else if (is_d16(p3_tile.format)) begin
          select   = slice[(D16_RES21+1)*lane];
          residual = RES_W'(signed'(slice[(D16_RES21+1)*lane+1+:D16_RES21]));
          reserved = slice[(D16_RES21+1)*lane+1+:D16_RES21] == 5'b1_0000;
        end else if (lane < WORD_LANES) begin
          select   = slice[(W32_RES21+1)*(lane%WORD_LANES)];
          residual = RES_W'(signed'(slice[(W32_RES21+1)*(lane%WORD_LANES)+1+:W32_RES21]));
          reserved = slice[(W32_RES21+1)*(lane%WORD_LANES)+1+:W32_RES21] == 11'b100_0000_0000;
        end
      end

      // Transfer sum, slot term, the lane's slope multiples and the residual, nine words to two
      assign gx = widen(slopes_q[3].gx[select]);
      assign gy = widen(slopes_q[3].gy[select]);

      always_comb begin
        eval_t s1;
        eval_t c1;
        eval_t s2;
        eval_t c2;
        eval_t s3;
        eval_t c3;
        eval_t s4;
        eval_t c4;
        eval_t s5;
        eval_t c5;
        eval_t s6;
        eval_t c6;
        {s1, c1} = carry_save(sum_q[select][TAB_ENTRIES], sum_q[select][4'(slot)], lane_x[0] ? gx <<< 4 : '0);
        {s2, c2} = carry_save(lane_x[1] ? gx <<< 5 : '0, lane_x[2] ? gx <<< 6 : '0, lane_y[0] ? gy <<< 4 : '0);
        {s3, c3} = carry_save(lane_y[1] ? gy <<< 5 : '0, lane_y[2] ? gy <<< 6 : '0, EVAL_W'(residual) <<< FRAC_W);
        {s4, c4} = carry_save(s1, c1, s2);
        {s5, c5} = carry_save(c2, s3, c3);
        {s6, c6} = carry_save(s4, c4, s5);
        {save, carry} = carry_save(s6, c6, c5);
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          save_q <= save[LaneW-1:0];
          carry_q <= carry[LaneW-1:0];
          residual_bad_q[Index] <= reserved;
          select_bad_q[Index] <= select && pipe_tag_q[3].one_plane;
        end
      end

      // The add takes two stages, low half first
      assign low = (HALF_W + 1)'(save_q[HALF_W-1:0]) + (HALF_W + 1)'(carry_q[HALF_W-1:0]);

      always_ff @(posedge clk) begin
        if (advance) begin
          low_q <= low[HALF_W-1:0];
          low_carry_q <= low[HALF_W];
          save_high_q <= save_q[LaneW-1:HALF_W];
          carry_high_q <= carry_q[LaneW-1:HALF_W];
          value_q[Index] <= PRED_W'(signed'({save_high_q + carry_high_q + (LaneW - HALF_W)'(low_carry_q), low_q}) >>>
                                    FRAC_W);
        end
      end

      assign value_bad[Index] = value_q[Index][PRED_W-1] || (value_q[Index] > PRED_W'(value_max(p6_tile.format)));
    end
  end

  logic       [          GroupLanes-1:0] lane_bad_q;
  logic       [          GroupLanes-1:0] lane_bad_early_q;
  logic                                  reject_acc_q;
  logic                                  error_acc_q;
  logic       [HoldBeats*AXI_DATA_W-1:0] words;
  logic       [          GroupLanes-1:0] lane_used;
  wz_format_e                            p5_format;
  logic       [                     1:0] p5_samples_log2;

  assign p5_format       = pipe_tag_q[5].tile.format;
  assign p5_samples_log2 = pipe_tag_q[5].tile.samples_log2;

  always_ff @(posedge clk) begin
    if (advance) begin
      lane_bad_early_q <= select_bad_q | residual_bad_q;
      lane_bad_q       <= lane_bad_early_q;
      stencil_group_q  <= pipe_tag_q[5].beat >= (depth_beats(p5_format, p5_samples_log2) >> 2);
      stencil_pair_q   <= p5_samples_log2 != 2'd0;
    end
  end

  // Raw words of the transfer, and the lanes that count for the checks
  always_comb begin
    words = '0;
    lane_used = '0;
    if (stencil_group_q) begin
      words = {(HoldBeats * AXI_DATA_W / STENCIL_W) {pipe_tag_q[6].stencil}};
    end else if (is_d16(p6_tile.format)) begin
      lane_used = '1;
      for (int unsigned j = 0; j < GroupLanes; j++) begin
        words[16*j+:16] = value_q[j][15:0];
      end
    end else begin
      for (int unsigned part = 0; part < HoldBeats; part++) begin
        for (int unsigned j = 0; j < WORD_LANES; j++) begin
          lane_used[part*SAMPLE_LANES+j] = 1'b1;
          words[part*AXI_DATA_W+32*j+:32] = (p6_tile.format == FMT_D24S8) ?
              {value_q[part*SAMPLE_LANES+j][23:0], pipe_tag_q[6].stencil} : value_q[part*SAMPLE_LANES+j][31:0];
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
  assign beat_reject = pipe_tag_q[6].header_bad || (pipe_tag_q[6].last && pipe_tag_q[6].length_bad) ||
      |((value_bad | lane_bad_q) & lane_used);
  assign beat_error = pipe_error_q[6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      reject_acc_q <= 1'b0;
      error_acc_q  <= 1'b0;
    end else begin
      if (advance && pipe_valid_q[6]) begin
        reject_acc_q <= (pipe_tag_q[6].beat != '0 && reject_acc_q) || beat_reject;
        error_acc_q  <= (pipe_tag_q[6].beat != '0 && error_acc_q) || beat_error;
      end
      if (advance) begin
        out_valid_q <= pipe_valid_q[6] || (read_state_q == RD_PASS && in_fire && pass_group_end) ||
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
        out_lines_q.last          <= pipe_tag_q[6].last;
        out_lines_q.reject        <= (pipe_tag_q[6].beat != '0 && reject_acc_q) || beat_reject;
        out_lines_q.error         <= (pipe_tag_q[6].beat != '0 && error_acc_q) || beat_error;
      end
    end
  end

  assign codec_cache_dec_valid = out_valid_q;
  assign codec_cache_dec_lines = out_lines_q;
  assign codec_dec_idle = read_state_q == RD_IDLE && block_valid_q == '0 && in_count_q == '0 && !i1_valid_q &&
      !out_valid_q && pipe_valid_q == '0;

endmodule
