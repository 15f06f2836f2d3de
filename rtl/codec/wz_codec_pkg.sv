// =============================================================================
// wz_codec_pkg.sv : Compressed tile format constants and helpers
// =============================================================================

package wz_codec_pkg;
  import wz_pkg::*;

  // ===========================================================================
  // Datapath widths
  // ===========================================================================

  localparam int unsigned SAMPLE_LANES = 16;
  localparam int unsigned WORD_LANES = 8;
  localparam int unsigned FRAC_W = 6;
  localparam int unsigned EVAL_W = 44;
  localparam int unsigned PRED_W = EVAL_W - FRAC_W;
  localparam int unsigned RES_W = PRED_W + 1;
  localparam int unsigned HALF_W = EVAL_W / 2;
  localparam int unsigned TAB_ENTRIES = 8;
  localparam int unsigned SAMPLE_IDX_W = 9;
  localparam int unsigned PLANES = 5;
  localparam int unsigned PLANE_IDX_W = 3;
  localparam int unsigned POINTS = 3 * PLANES;

  // Encoder transfers: two lines, four beats, one buffer row
  localparam int unsigned XFER_BEATS = 4;
  localparam int unsigned XFER_W = XFER_BEATS * AXI_DATA_W;
  localparam int unsigned XFER_LANES = XFER_BEATS * SAMPLE_LANES;

  // Encoder tile slots: a compressed tile holds its slot from its first transfer to its format
  // choice, about twice its transfers plus 12 cycles, so eight slots keep two lines per clock
  // for tiles of two transfers and more
  localparam int unsigned ENC_SLOTS = 8;
  localparam int unsigned ENC_SLOT_W = 3;

  // Field slots: a compressed tile holds one from its residual pass to its last block beat
  localparam int unsigned FIELD_SLOTS = 8;
  localparam int unsigned FIELD_SLOT_W = 3;

  // ===========================================================================
  // Block layout
  // ===========================================================================

  localparam int unsigned FIELD_W = 192;
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned HEADER_CHUNKS = 4;
  localparam int unsigned HEADER_W = CHUNK_W * HEADER_CHUNKS;
  localparam int unsigned SLICE41_W = 48;
  localparam int unsigned SLICE21_W = 96;
  localparam int unsigned SIDE_FIELD_W = SLICE41_W + 2 * SLICE21_W;

  // Widest header fields (32-bit formats)
  localparam int unsigned BASE_W = 41;
  localparam int unsigned SLOPE_W = 33;

  // Field widths by depth class
  localparam int unsigned D16_RES41 = 3;
  localparam int unsigned D16_RES21 = 5;
  localparam int unsigned D16_BASE = 26;
  localparam int unsigned D16_SLOPE = 18;
  localparam int unsigned W32_RES41 = 6;
  localparam int unsigned W32_RES21 = 11;
  localparam int unsigned W32_BASE = 41;
  localparam int unsigned W32_SLOPE = 33;

  // Header codes
  localparam logic [1:0] CODE_ONE_PLANE = 2'd1;
  localparam logic [1:0] CODE_TWO_PLANES = 2'd2;

  // Largest value of each depth format
  localparam logic [31:0] D16_MAX = 32'h0000_FFFF;
  localparam logic [31:0] D24_MAX = 32'h00FF_FFFF;
  localparam logic [31:0] D32F_MAX = 32'h3F80_0000;

  typedef enum logic [PLANE_IDX_W-1:0] {
    PLANE_WIDE = 3'd0,
    PLANE_TL   = 3'd1,
    PLANE_TR   = 3'd2,
    PLANE_BL   = 3'd3,
    PLANE_BR   = 3'd4
  } wz_codec_plane_e;

  typedef logic signed [EVAL_W-1:0] eval_t;
  typedef eval_t [TAB_ENTRIES-1:0] table_t;

  // Three words to two, with the carry word already shifted into place
  function automatic logic [2*EVAL_W-1:0] carry_save(input eval_t a, input eval_t b,
                                                     input eval_t c);
    eval_t sum;
    eval_t carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return {sum, carry};
  endfunction

  typedef struct packed {
    logic signed [BASE_W-1:0]  base;
    logic signed [SLOPE_W-1:0] gx;
    logic signed [SLOPE_W-1:0] gy;
  } wz_codec_plane_t;

  // Captured tile handed from the input side to the fit
  typedef struct packed {
    wz_codec_enc_tile_t           tile;
    logic [POINTS-1:0][31:0]      points;
    logic [STENCIL_W-1:0]         stencil;
    logic                         uniform;
  } wz_codec_enc_rec_t;

  // Fitted planes of one tile, with each lane's offset
  typedef struct packed {
    wz_codec_enc_tile_t                     tile;
    logic                                   skip;
    logic [STENCIL_W-1:0]                   stencil;
    logic [PLANES-1:0][SLOPE_W-1:0]         gx;
    logic [PLANES-1:0][SLOPE_W-1:0]         gy;
    logic [PLANES-1:0][EVAL_W-1:0]          base;
    logic [PLANES-1:0][SAMPLE_LANES-1:0][EVAL_W-1:0] lane_off;
  } wz_codec_enc_set_t;

  // Tile handed from the format choice to the output side
  typedef struct packed {
    wz_codec_enc_info_t      info;
    wz_format_e              format;
    logic [1:0]              samples_log2;
    logic                    pair_b;
    logic [ENC_SLOT_W-1:0]   tile_slot;
    logic [FIELD_SLOT_W-1:0] field_slot;
    logic                    error;
    logic [HEADER_W-1:0]     header;
  } wz_codec_enc_job_t;

  // ===========================================================================
  // Tile geometry
  // ===========================================================================

  function automatic logic [ENC_SLOT_W-1:0] next_enc_slot(input logic [ENC_SLOT_W-1:0] slot);
    return (32'(slot) == ENC_SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic is_d16(input wz_format_e format);
    return format == FMT_D16;
  endfunction

  function automatic logic [CODEC_BEATS_W-1:0] depth_beats(input wz_format_e format,
                                                           input logic [1:0] samples_log2);
    return is_d16(format) ? CODEC_BEATS_W'(4) << samples_log2 : CODEC_BEATS_W'(8) << samples_log2;
  endfunction

  function automatic logic [CODEC_BEATS_W-1:0] stencil_beats(input wz_format_e format,
                                                             input logic [1:0] samples_log2);
    return (format == FMT_D32FS8) ? CODEC_BEATS_W'(2) << samples_log2 : '0;
  endfunction

  function automatic logic [CODEC_BEATS_W-1:0] block_beats(
      input wz_format_e format, input logic [1:0] samples_log2, input wz_tile_state_e state);
    case (state)
      TSTATE_C41: return depth_beats(format, samples_log2) >> 2;
      TSTATE_C21: return depth_beats(format, samples_log2) >> 1;
      TSTATE_RAW: return depth_beats(format, samples_log2) + stencil_beats(format, samples_log2);
      default:    return '0;
    endcase
  endfunction

  // Sample index of a lane within a beat
  function automatic logic [SAMPLE_IDX_W-1:0] lane_sample(
      input wz_format_e format, input logic [CODEC_BEATS_W-1:0] beat, input logic [3:0] lane);
    logic [SAMPLE_IDX_W+3:0] index;
    index = is_d16(format) ? ((SAMPLE_IDX_W + 4)'(beat) << 4) : ((SAMPLE_IDX_W + 4)'(beat) << 3);
    return SAMPLE_IDX_W'(index + (SAMPLE_IDX_W + 4)'(lane));
  endfunction

  function automatic logic [5:0] sample_pixel(input logic [SAMPLE_IDX_W-1:0] sample,
                                              input logic [1:0] samples_log2);
    return 6'(sample >> samples_log2);
  endfunction

  function automatic logic [2:0] sample_slot(input logic [2:0] sample_low,
                                             input logic [1:0] samples_log2);
    return sample_low & ((3'd1 << samples_log2) - 3'd1);
  endfunction

  // Each coordinate takes every other bit of the pixel index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] morton_x(input logic [5:0] pixel);
    return {pixel[4], pixel[2], pixel[0]};
  endfunction

  function automatic logic [2:0] morton_y(input logic [5:0] pixel);
    return {pixel[5], pixel[3], pixel[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Plane points
  // ===========================================================================

  // Pixel (x, y) of the reference, the x partner and the y partner of a plane
  function automatic logic [5:0] point_pixel(input wz_codec_plane_e plane, input logic [1:0] role);
    logic [2:0] x;
    logic [2:0] y;
    case (plane)
      PLANE_WIDE:
      {x, y} = (role == 2'd0) ? {3'd2, 3'd2} : (role == 2'd1) ? {3'd6, 3'd2} : {3'd2, 3'd6};
      PLANE_TL:
      {x, y} = (role == 2'd0) ? {3'd0, 3'd0} : (role == 2'd1) ? {3'd2, 3'd0} : {3'd0, 3'd2};
      PLANE_TR:
      {x, y} = (role == 2'd0) ? {3'd7, 3'd0} : (role == 2'd1) ? {3'd5, 3'd0} : {3'd7, 3'd2};
      PLANE_BL:
      {x, y} = (role == 2'd0) ? {3'd0, 3'd7} : (role == 2'd1) ? {3'd2, 3'd7} : {3'd0, 3'd5};
      default:
      {x, y} = (role == 2'd0) ? {3'd7, 3'd7} : (role == 2'd1) ? {3'd5, 3'd7} : {3'd7, 3'd5};
    endcase
    return pixel_morton(x, y);
  endfunction

  // ===========================================================================
  // Header fields
  // ===========================================================================

  function automatic int unsigned res41_w(input wz_format_e format);
    return is_d16(format) ? D16_RES41 : W32_RES41;
  endfunction

  function automatic int unsigned res21_w(input wz_format_e format);
    return is_d16(format) ? D16_RES21 : W32_RES21;
  endfunction

  function automatic int unsigned base_w(input wz_format_e format);
    return is_d16(format) ? D16_BASE : W32_BASE;
  endfunction

  function automatic int unsigned slope_w(input wz_format_e format);
    return is_d16(format) ? D16_SLOPE : W32_SLOPE;
  endfunction

  function automatic int unsigned plane_pos(input wz_format_e format, input int unsigned index);
    return (is_d16(format) ? 2 : 10) + index * (base_w(format) + 2 * slope_w(format));
  endfunction

  function automatic int unsigned header_used(input wz_format_e format,
                                              input wz_tile_state_e state);
    return plane_pos(format, (state == TSTATE_C41) ? 1 : 2);
  endfunction

  function automatic logic [HEADER_W-1:0] header_pack(
      input wz_format_e format, input logic [1:0] code, input logic [STENCIL_W-1:0] stencil,
      input wz_codec_plane_t plane0, input wz_codec_plane_t plane1);
    logic [HEADER_W-1:0] header;
    if (is_d16(format)) begin
      header = HEADER_W'({
        plane1.gy[D16_SLOPE-1:0],
        plane1.gx[D16_SLOPE-1:0],
        plane1.base[D16_BASE-1:0],
        plane0.gy[D16_SLOPE-1:0],
        plane0.gx[D16_SLOPE-1:0],
        plane0.base[D16_BASE-1:0],
        code
      });
    end else begin
      header = HEADER_W'({
        plane1.gy, plane1.gx, plane1.base, plane0.gy, plane0.gx, plane0.base, stencil, code
      });
    end
    return header;
  endfunction

  function automatic wz_codec_plane_t header_plane(
      input wz_format_e format, input logic [HEADER_W-1:0] header, input logic index);
    wz_codec_plane_t plane;
    logic [W32_BASE+2*W32_SLOPE-1:0] fields;
    fields = (W32_BASE + 2 * W32_SLOPE)'(header >> plane_pos(format, 32'(index)));
    if (is_d16(format)) begin
      plane.base = BASE_W'(signed'(fields[D16_BASE-1:0]));
      plane.gx   = SLOPE_W'(signed'(fields[D16_BASE+:D16_SLOPE]));
      plane.gy   = SLOPE_W'(signed'(fields[D16_BASE+D16_SLOPE+:D16_SLOPE]));
    end else begin
      plane.base = fields[W32_BASE-1:0];
      plane.gx   = fields[W32_BASE+:W32_SLOPE];
      plane.gy   = fields[W32_BASE+W32_SLOPE+:W32_SLOPE];
    end
    return plane;
  endfunction

  function automatic logic fits_signed(input logic signed [EVAL_W-1:0] value,
                                       input int unsigned width);
    logic signed [EVAL_W-1:0] low;
    logic signed [EVAL_W-1:0] high;
    low  = -(EVAL_W'(1) <<< (width - 1));
    high = (EVAL_W'(1) <<< (width - 1)) - 1;
    return (value >= low) && (value <= high);
  endfunction

  // Residuals leave out the most negative code, which the checker rejects
  function automatic logic fits_residual(input logic signed [EVAL_W-1:0] value,
                                         input int unsigned width);
    logic signed [EVAL_W-1:0] limit;
    limit = (EVAL_W'(1) <<< (width - 1)) - 1;
    return (value >= -limit) && (value <= limit);
  endfunction

  function automatic logic [31:0] value_max(input wz_format_e format);
    case (format)
      FMT_D16:   return D16_MAX;
      FMT_D24S8: return D24_MAX;
      default:   return D32F_MAX;
    endcase
  endfunction

  // Depth value of a lane of a raw depth beat
  // 32-bit formats use the low three lane bits, so lanes 8 to 15 repeat lanes 0 to 7
  function automatic logic [31:0] lane_depth(
      input wz_format_e format, input logic [AXI_DATA_W-1:0] data, input logic [3:0] lane);
    case (format)
      FMT_D16:   return 32'(data[16*lane+:16]);
      FMT_D24S8: return 32'(data[32*lane[2:0]+8+:24]);
      default:   return data[32*lane[2:0]+:32];
    endcase
  endfunction

endpackage
