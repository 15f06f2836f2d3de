// =============================================================================
// wz_codec_enc_in.sv : Encoder input side, capture and exact range
// =============================================================================

module wz_codec_enc_in
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   cache_codec_enc_valid,
    output logic                                   cache_codec_enc_ready,
    input  wz_codec_enc_tile_t                     cache_codec_enc_tile,
    input  wz_codec_lines_t                        cache_codec_enc_lines,
    input  logic               [    ENC_SLOTS-1:0] enc_slot_release,
    input  logic                                   enc_rec_room,
    output logic                                   enc_write,
    output logic               [   ENC_SLOT_W-1:0] enc_write_slot,
    output logic               [CODEC_BEATS_W-1:0] enc_write_row,
    output logic               [       XFER_W-1:0] enc_write_data,
    output logic                                   enc_rec_valid,
    output wz_codec_enc_rec_t                      enc_rec,
    output logic                                   enc_range_valid,
    output logic               [             63:0] enc_range,
    output logic               [    ENC_SLOTS-1:0] enc_slot_full,
    output logic                                   enc_in_idle
);

  localparam int unsigned RangeLevels = 6;

  typedef logic [31:0] value_t;

  logic                                   in_fire;
  logic                                   running_q;
  logic               [   ENC_SLOT_W-1:0] fill_slot_q;
  logic               [CODEC_BEATS_W-1:0] in_row_q;
  logic               [    ENC_SLOTS-1:0] slot_busy_q;
  logic               [    ENC_SLOTS-1:0] slot_full_q;

  logic                                   i1_valid_q;
  logic               [   ENC_SLOT_W-1:0] i1_slot_q;
  logic                                   i1_last_q;
  logic                                   i1_pair_q;
  logic               [CODEC_BEATS_W-1:0] i1_row_q;
  wz_codec_enc_tile_t                     i1_tile_q;
  logic               [       XFER_W-1:0] i1_data_q;
  logic               [CODEC_BEATS_W-1:0] i1_first_beat;
  logic               [CODEC_BEATS_W-1:0] i1_depth_beats;
  logic                                   i1_depth;
  logic                                   i1_depth_last;
  logic                                   i1_stencil_first;
  logic                                   i1_stencil_match;
  logic               [    STENCIL_W-1:0] i1_stencil_ref;

  logic               [    STENCIL_W-1:0] stencil_q;
  logic                                   uniform_q;
  value_t             [       POINTS-1:0] point_q;

  // The port stays closed until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Transfer capture
  // ===========================================================================

  assign cache_codec_enc_ready = running_q && !slot_busy_q[fill_slot_q] && enc_rec_room;
  assign in_fire = cache_codec_enc_valid && cache_codec_enc_ready;

  // A lone line that does not end the tile waits here for the next one, so that every row
  // but a plane's odd last line holds four beats. Pairs start on a row.
  logic              half_q;
  logic [LINE_W-1:0] half_line_q;
  logic              row_done;
  logic [XFER_W-1:0] row_data;

  assign row_done = in_fire && (cache_codec_enc_lines.pair || half_q || cache_codec_enc_lines.last);
  assign row_data = cache_codec_enc_lines.pair ? cache_codec_enc_lines.data :
      half_q ? {cache_codec_enc_lines.data[0], half_line_q} : XFER_W'(cache_codec_enc_lines.data[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q <= '0;
      in_row_q    <= '0;
      half_q      <= 1'b0;
      i1_valid_q  <= 1'b0;
    end else begin
      i1_valid_q <= row_done;
      if (in_fire) begin
        half_q <= !row_done;
      end
      if (row_done) begin
        in_row_q <= cache_codec_enc_lines.last ? '0 : in_row_q + 1'b1;
        if (cache_codec_enc_lines.last) begin
          fill_slot_q <= next_enc_slot(fill_slot_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !row_done) begin
      half_line_q <= cache_codec_enc_lines.data[0];
    end
    if (row_done) begin
      i1_slot_q <= fill_slot_q;
      i1_last_q <= cache_codec_enc_lines.last;
      i1_pair_q <= cache_codec_enc_lines.pair || half_q;
      i1_row_q  <= in_row_q;
      i1_tile_q <= cache_codec_enc_tile;
      i1_data_q <= row_data;
    end
  end

  assign i1_first_beat = i1_row_q << 2;
  assign i1_depth_beats = depth_beats(i1_tile_q.format, i1_tile_q.samples_log2);
  assign i1_depth = i1_first_beat < i1_depth_beats;
  assign i1_depth_last = i1_first_beat + CODEC_BEATS_W'(XFER_BEATS) == i1_depth_beats;
  assign i1_stencil_first = (i1_tile_q.format == FMT_D32FS8) ? (i1_first_beat == i1_depth_beats) : (i1_row_q == '0);
  assign i1_stencil_ref = i1_stencil_first ? i1_data_q[STENCIL_W-1:0] : stencil_q;

  // Stencil bytes: low byte of each D24S8 word, every byte of a D32F stencil beat. A lone
  // line fills only the first two beats.
  always_comb begin
    i1_stencil_match = 1'b1;
    for (int unsigned k = 0; k < XFER_BEATS; k++) begin
      if (k < 2 || i1_pair_q) begin
        if (i1_tile_q.format == FMT_D24S8) begin
          for (int unsigned j = 0; j < WORD_LANES; j++) begin
            i1_stencil_match &= (i1_data_q[AXI_DATA_W*k+32*j+:STENCIL_W] == i1_stencil_ref);
          end
        end else if (i1_tile_q.format == FMT_D32FS8 && !i1_depth) begin
          for (int unsigned j = 0; j < AXI_DATA_W / STENCIL_W; j++) begin
            i1_stencil_match &= (i1_data_q[AXI_DATA_W*k+STENCIL_W*j+:STENCIL_W] == i1_stencil_ref);
          end
        end
      end
    end
  end

  // Plane points: sample 0 of fixed pixels
  value_t [POINTS-1:0] point_next;

  for (genvar pt = 0; pt < POINTS; pt++) begin : g_point
    logic [SAMPLE_IDX_W-1:0] sample;
    logic [CODEC_BEATS_W-1:0] beat;
    logic [3:0] lane;

    assign sample = SAMPLE_IDX_W'(point_pixel(wz_codec_plane_e'(pt / 3), 2'(pt % 3))) << i1_tile_q.samples_log2;
    assign beat = is_d16(i1_tile_q.format) ? CODEC_BEATS_W'(sample >> 4) : CODEC_BEATS_W'(sample >> 3);
    assign lane = is_d16(i1_tile_q.format) ? sample[3:0] : {1'b0, sample[2:0]};
    assign point_next[pt] = (beat >> 2 == i1_row_q) ? lane_depth(
        i1_tile_q.format, i1_data_q[AXI_DATA_W*beat[1:0]+:AXI_DATA_W], lane
    ) : point_q[pt];
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      point_q   <= point_next;
      uniform_q <= (i1_row_q == '0 || uniform_q) && i1_stencil_match;
      if (i1_stencil_first) begin
        stencil_q <= i1_data_q[STENCIL_W-1:0];
      end
    end
  end

  assign enc_rec_valid   = i1_valid_q && i1_last_q;
  assign enc_rec.tile    = i1_tile_q;
  assign enc_rec.points  = point_next;
  assign enc_rec.stencil = i1_stencil_ref;
  assign enc_rec.uniform = (i1_row_q == '0 || uniform_q) && i1_stencil_match;

  // ===========================================================================
  // Exact depth range, one compare level per stage
  // ===========================================================================

  logic   [ RangeLevels:1]                   range_valid_q;
  logic   [ RangeLevels:1]                   range_first_q;
  logic   [ RangeLevels:1]                   range_last_q;
  value_t [ RangeLevels:1][XFER_LANES/2-1:0] range_min_q;
  value_t [ RangeLevels:1][XFER_LANES/2-1:0] range_max_q;
  value_t [XFER_LANES-1:0]                   lane_value;
  value_t                                    acc_min_q;
  value_t                                    acc_max_q;
  value_t                                    tile_min;
  value_t                                    tile_max;

  for (genvar lane = 0; lane < XFER_LANES; lane++) begin : g_lane_value
    assign lane_value[lane] = lane_depth(
        i1_tile_q.format, i1_data_q[AXI_DATA_W*(lane/SAMPLE_LANES)+:AXI_DATA_W], 4'(lane % SAMPLE_LANES)
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= '0;
    end else begin
      range_valid_q <= {range_valid_q[RangeLevels-1:1], i1_valid_q && i1_depth};
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q && i1_depth) begin
      range_first_q[1] <= i1_row_q == '0;
      range_last_q[1]  <= i1_depth_last;
      for (int unsigned j = 0; j < XFER_LANES / 2; j++) begin
        range_min_q[1][j] <= (lane_value[2*j] < lane_value[2*j+1]) ? lane_value[2*j] : lane_value[2*j+1];
        range_max_q[1][j] <= (lane_value[2*j] > lane_value[2*j+1]) ? lane_value[2*j] : lane_value[2*j+1];
      end
    end
  end

  for (genvar level = 2; level <= RangeLevels; level++) begin : g_range
    always_ff @(posedge clk) begin
      if (range_valid_q[level-1]) begin
        range_first_q[level] <= range_first_q[level-1];
        range_last_q[level]  <= range_last_q[level-1];
        for (int unsigned j = 0; j < (XFER_LANES >> level); j++) begin
          range_min_q[level][j] <= (range_min_q[level-1][2*j] < range_min_q[level-1][2*j+1]) ?
              range_min_q[level-1][2*j] : range_min_q[level-1][2*j+1];
          range_max_q[level][j] <= (range_max_q[level-1][2*j] > range_max_q[level-1][2*j+1]) ?
              range_max_q[level-1][2*j] : range_max_q[level-1][2*j+1];
        end
      end
    end
  end

  assign tile_min = (range_first_q[RangeLevels] || range_min_q[RangeLevels][0] < acc_min_q) ?
      range_min_q[RangeLevels][0] : acc_min_q;
  assign tile_max = (range_first_q[RangeLevels] || range_max_q[RangeLevels][0] > acc_max_q) ?
      range_max_q[RangeLevels][0] : acc_max_q;

  always_ff @(posedge clk) begin
    if (range_valid_q[RangeLevels]) begin
      acc_min_q <= tile_min;
      acc_max_q <= tile_max;
    end
  end

  assign enc_range_valid = range_valid_q[RangeLevels] && range_last_q[RangeLevels];
  assign enc_range       = {tile_max, tile_min};

  // ===========================================================================
  // Slot state
  // ===========================================================================

  // A slot is busy from its last input transfer until its release (format choice, or last
  // raw beat), and full once that transfer is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_full_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < ENC_SLOTS; slot++) begin
        if (in_fire && cache_codec_enc_lines.last && fill_slot_q == ENC_SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (enc_slot_release[slot]) begin
          slot_busy_q[slot] <= 1'b0;
        end
        if (i1_valid_q && i1_last_q && i1_slot_q == ENC_SLOT_W'(slot)) begin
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

  assign enc_write      = i1_valid_q;
  assign enc_write_slot = i1_slot_q;
  assign enc_write_row  = i1_row_q;
  assign enc_write_data = i1_data_q;
  assign enc_slot_full  = slot_full_q;
  assign enc_in_idle    = (slot_busy_q == '0) && (in_row_q == '0) && !half_q && !i1_valid_q && (range_valid_q == '0);

endmodule
