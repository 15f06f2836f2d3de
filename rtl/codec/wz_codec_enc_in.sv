// =============================================================================
// wz_codec_enc_in.sv : Encoder input side, capture and exact range
// =============================================================================

module wz_codec_enc_in
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cache_codec_enc_valid,
    output logic                                         cache_codec_enc_ready,
    input  wz_codec_enc_tile_t                           cache_codec_enc_tile,
    input  wz_codec_lines_t                              cache_codec_enc_lines,
    input  logic               [    ENC_SLOTS-1:0]       enc_slot_release,
    output logic                                         enc_write,
    output logic               [   ENC_SLOT_W-1:0]       enc_write_slot,
    output logic               [CODEC_BEATS_W-1:0]       enc_write_beat,
    output logic               [   AXI_DATA_W-1:0]       enc_write_data,
    output logic               [    ENC_SLOTS-1:0]       enc_slot_full,
    output wz_codec_enc_tile_t                           enc_slot_tile        [ENC_SLOTS],
    output logic               [       POINTS-1:0][31:0] enc_slot_points      [ENC_SLOTS],
    output logic               [    STENCIL_W-1:0]       enc_slot_stencil     [ENC_SLOTS],
    output logic                                         enc_slot_uniform     [ENC_SLOTS],
    output logic               [             31:0]       enc_slot_min         [ENC_SLOTS],
    output logic               [             31:0]       enc_slot_max         [ENC_SLOTS],
    output logic                                         enc_in_idle
);

  localparam int unsigned RangeLevels = 4;

  typedef logic [31:0] value_t;

  logic                                   in_fire;
  logic                                   running_q;
  logic               [   ENC_SLOT_W-1:0] fill_slot_q;
  logic               [CODEC_BEATS_W-1:0] in_count_q;
  logic               [    ENC_SLOTS-1:0] slot_busy_q;
  logic               [    ENC_SLOTS-1:0] slot_full_q;

  logic                                   i1_valid_q;
  logic               [   ENC_SLOT_W-1:0] i1_slot_q;
  logic                                   i1_last_q;
  logic               [CODEC_BEATS_W-1:0] i1_beat_q;
  wz_codec_enc_tile_t                     i1_tile_q;
  logic               [   AXI_DATA_W-1:0] i1_data_q;
  logic                                   i1_depth;
  logic                                   i1_stencil_first;
  logic                                   i1_stencil_match;
  logic               [    STENCIL_W-1:0] i1_stencil_ref;

  wz_codec_enc_tile_t                     tile_q           [ENC_SLOTS];
  value_t             [       POINTS-1:0] point_q          [ENC_SLOTS];
  logic               [    STENCIL_W-1:0] stencil_q        [ENC_SLOTS];
  logic                                   uniform_q        [ENC_SLOTS];
  value_t                                 min_q            [ENC_SLOTS];
  value_t                                 max_q            [ENC_SLOTS];

  // The port stays closed until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Line transfers split into beats
  // ===========================================================================

  // A transfer is held whole and passed on one beat per clock, so the port takes
  // two lines per clock only as fast as the capture below takes beats
  localparam int unsigned HoldBeats = CODEC_LINES * BEATS_PER_LINE;
  localparam int unsigned HoldW = $clog2(HoldBeats + 1);

  logic               [HoldBeats-1:0][AXI_DATA_W-1:0] hold_data_q;
  logic               [    HoldW-1:0]                 hold_left_q;
  logic               [    HoldW-1:0]                 hold_index_q;
  logic                                               hold_last_q;
  wz_codec_enc_tile_t                                 hold_tile_q;
  logic                                               hold_take;
  logic                                               beat_valid;
  wz_codec_beat_t                                     beat;
  wz_codec_enc_tile_t                                 beat_tile;

  assign beat_valid = hold_left_q != '0;
  assign beat.data  = hold_data_q[hold_index_q[$clog2(HoldBeats)-1:0]];
  assign beat.last  = hold_last_q && hold_left_q == HoldW'(1);
  assign beat_tile  = hold_tile_q;
  assign in_fire    = beat_valid && !slot_busy_q[fill_slot_q];

  assign cache_codec_enc_ready = running_q && (!beat_valid || (in_fire && hold_left_q == HoldW'(1)));
  assign hold_take = cache_codec_enc_valid && cache_codec_enc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left_q  <= '0;
      hold_index_q <= '0;
    end else if (hold_take) begin
      hold_left_q  <= cache_codec_enc_lines.pair ? HoldW'(HoldBeats) : HoldW'(BEATS_PER_LINE);
      hold_index_q <= '0;
    end else if (in_fire) begin
      hold_left_q  <= hold_left_q - 1'b1;
      hold_index_q <= hold_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      hold_data_q <= cache_codec_enc_lines.data;
      hold_last_q <= cache_codec_enc_lines.last;
      hold_tile_q <= cache_codec_enc_tile;
    end
  end

  // ===========================================================================
  // Beat capture
  // ===========================================================================


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q <= '0;
      in_count_q  <= '0;
      i1_valid_q  <= 1'b0;
    end else begin
      i1_valid_q <= in_fire;
      if (in_fire) begin
        in_count_q <= beat.last ? '0 : in_count_q + 1'b1;
        if (beat.last) begin
          fill_slot_q <= next_enc_slot(fill_slot_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      i1_slot_q <= fill_slot_q;
      i1_last_q <= beat.last;
      i1_beat_q <= in_count_q;
      i1_tile_q <= beat_tile;
      i1_data_q <= beat.data;
    end
  end

  assign i1_depth = i1_beat_q < depth_beats(i1_tile_q.format, i1_tile_q.samples_log2);
  assign i1_stencil_first = (i1_tile_q.format == FMT_D32FS8) ? (i1_beat_q == depth_beats(
      i1_tile_q.format, i1_tile_q.samples_log2
  )) : (i1_beat_q == '0);
  assign i1_stencil_ref = i1_stencil_first ? i1_data_q[STENCIL_W-1:0] : stencil_q[i1_slot_q];

  // Stencil bytes: low byte of each D24S8 word, every byte of a D32F stencil beat
  always_comb begin
    i1_stencil_match = 1'b1;
    if (i1_tile_q.format == FMT_D24S8) begin
      for (int unsigned j = 0; j < WORD_LANES; j++) begin
        i1_stencil_match &= (i1_data_q[32*j+:STENCIL_W] == i1_stencil_ref);
      end
    end else if (i1_tile_q.format == FMT_D32FS8 && !i1_depth) begin
      for (int unsigned j = 0; j < AXI_DATA_W / STENCIL_W; j++) begin
        i1_stencil_match &= (i1_data_q[STENCIL_W*j+:STENCIL_W] == i1_stencil_ref);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      if (i1_beat_q == '0) begin
        tile_q[i1_slot_q] <= i1_tile_q;
      end
      if (i1_stencil_first) begin
        stencil_q[i1_slot_q] <= i1_data_q[STENCIL_W-1:0];
      end
      if (i1_beat_q == '0) begin
        uniform_q[i1_slot_q] <= i1_stencil_match;
      end else begin
        uniform_q[i1_slot_q] <= uniform_q[i1_slot_q] && i1_stencil_match;
      end
    end
  end

  // Plane points: sample 0 of fixed pixels
  logic [POINTS-1:0][CODEC_BEATS_W-1:0] point_beat;
  logic [POINTS-1:0][              3:0] point_lane;

  for (genvar pt = 0; pt < POINTS; pt++) begin : g_point
    logic [SAMPLE_IDX_W-1:0] sample;

    assign sample = SAMPLE_IDX_W'(point_pixel(
        wz_codec_plane_e'(pt / 3), 2'(pt % 3)
    )) << i1_tile_q.samples_log2;
    assign point_beat[pt] = is_d16(
        i1_tile_q.format
    ) ? CODEC_BEATS_W'(sample >> 4) : CODEC_BEATS_W'(sample >> 3);
    assign point_lane[pt] = is_d16(i1_tile_q.format) ? sample[3:0] : {1'b0, sample[2:0]};
  end

  always_ff @(posedge clk) begin
    for (int unsigned pt = 0; pt < POINTS; pt++) begin
      if (i1_valid_q && i1_beat_q == point_beat[pt]) begin
        point_q[i1_slot_q][pt] <= lane_depth(i1_tile_q.format, i1_data_q, point_lane[pt]);
      end
    end
  end

  // ===========================================================================
  // Exact depth range, one compare level per stage
  // ===========================================================================

  logic   [RangeLevels:0]                   range_valid_q;
  logic   [RangeLevels:0]                   range_first_q;
  logic   [RangeLevels:0]                   range_last_q;
  logic   [RangeLevels:0]                   range_depth_q;
  logic   [RangeLevels:0][  ENC_SLOT_W-1:0] range_slot_q;
  value_t [RangeLevels:0][SAMPLE_LANES-1:0] range_min_q;
  value_t [RangeLevels:0][SAMPLE_LANES-1:0] range_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= '0;
    end else begin
      range_valid_q <= {range_valid_q[RangeLevels-1:0], i1_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      range_first_q[0] <= i1_beat_q == '0;
      range_last_q[0]  <= i1_last_q;
      range_depth_q[0] <= i1_depth;
      range_slot_q[0]  <= i1_slot_q;
      for (int unsigned j = 0; j < SAMPLE_LANES; j++) begin
        range_min_q[0][j] <= lane_depth(i1_tile_q.format, i1_data_q, 4'(j));
        range_max_q[0][j] <= lane_depth(i1_tile_q.format, i1_data_q, 4'(j));
      end
    end
  end

  for (genvar level = 1; level <= RangeLevels; level++) begin : g_range
    always_ff @(posedge clk) begin
      if (range_valid_q[level-1]) begin
        range_first_q[level] <= range_first_q[level-1];
        range_last_q[level]  <= range_last_q[level-1];
        range_depth_q[level] <= range_depth_q[level-1];
        range_slot_q[level]  <= range_slot_q[level-1];
        for (int unsigned j = 0; j < (SAMPLE_LANES >> level); j++) begin
          range_min_q[level][j] <= (range_min_q[level-1][2*j] < range_min_q[level-1][2*j+1]) ?
              range_min_q[level-1][2*j] : range_min_q[level-1][2*j+1];
          range_max_q[level][j] <= (range_max_q[level-1][2*j] > range_max_q[level-1][2*j+1]) ?
              range_max_q[level-1][2*j] : range_max_q[level-1][2*j+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (range_valid_q[RangeLevels] && range_depth_q[RangeLevels]) begin
      if (range_first_q[RangeLevels] || range_min_q[RangeLevels][0] < min_q[range_slot_q[RangeLevels]]) begin
        min_q[range_slot_q[RangeLevels]] <= range_min_q[RangeLevels][0];
      end
      if (range_first_q[RangeLevels] || range_max_q[RangeLevels][0] > max_q[range_slot_q[RangeLevels]]) begin
        max_q[range_slot_q[RangeLevels]] <= range_max_q[RangeLevels][0];
      end
    end
  end

  // A slot is busy from its last input beat until its release (hand-over, or last raw beat)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_full_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < ENC_SLOTS; slot++) begin
        if (in_fire && beat.last && fill_slot_q == ENC_SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (enc_slot_release[slot]) begin
          slot_busy_q[slot] <= 1'b0;
        end
        if (range_valid_q[RangeLevels] && range_last_q[RangeLevels] &&
            range_slot_q[RangeLevels] == ENC_SLOT_W'(slot)) begin
          slot_full_q[slot] <= 1'b1;
        end else if (enc_slot_release[slot]) begin
          slot_full_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign enc_write = i1_valid_q;
  assign enc_write_slot = i1_slot_q;
  assign enc_write_beat = i1_beat_q;
  assign enc_write_data = i1_data_q;
  assign enc_slot_full = slot_full_q;
  assign enc_slot_tile = tile_q;
  assign enc_slot_points = point_q;
  assign enc_slot_stencil = stencil_q;
  assign enc_slot_uniform = uniform_q;
  assign enc_slot_min = min_q;
  assign enc_slot_max = max_q;
  assign enc_in_idle = !beat_valid && (slot_busy_q == '0) && (in_count_q == '0) && !i1_valid_q && (range_valid_q == '0);

endmodule
