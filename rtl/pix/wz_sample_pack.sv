// =============================================================================
// wz_sample_pack.sv : Line words and byte enables of one tested quad
// =============================================================================

module wz_sample_pack
  import wz_pkg::*;
(
    input  wz_format_e                                     pack_format,
    input  logic       [           1:0]                    pack_samples_log2,
    input  logic       [QUAD_IDX_W-1:0]                    pack_quad_idx,
    input  logic       [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] pack_depth,
    input  logic       [QUAD_COV_W-1:0][    STENCIL_W-1:0] pack_stencil,
    input  logic       [QUAD_COV_W-1:0]                    pack_depth_write,
    input  logic       [QUAD_COV_W-1:0]                    pack_stencil_write,
    output logic       [           1:0][       LINE_W-1:0] pack_depth_data,
    output logic       [           1:0][   LINE_BYTES-1:0] pack_depth_byte_en,
    output logic       [    LINE_W-1:0]                    pack_stencil_data,
    output logic       [LINE_BYTES-1:0]                    pack_stencil_byte_en
);

  localparam int unsigned LineWords = LINE_BYTES / 4;
  localparam int unsigned LineHalves = LINE_BYTES / 2;

  // Sample slot (pixel * MAX_SAMPLES + sample) at an offset inside the quad
  function automatic int unsigned slot_of(input int unsigned offset, input int unsigned count_log2);
    return (offset >> count_log2) * MAX_SAMPLES + (offset & ((1 << count_log2) - 1));
  endfunction

  // Quads of one sample count that share a line of line_units units
  function automatic int unsigned places_of(input int unsigned line_units,
                                            input int unsigned count_log2);
    return line_units >> (count_log2 + 2);
  endfunction

  logic [2*LineWords-1:0][SAMPLE_WORD_W-1:0] word_data;
  logic [2*LineWords-1:0][              3:0] word_byte_en;
  logic [ LineHalves-1:0][             15:0] half_data;
  logic [ LineHalves-1:0][              1:0] half_byte_en;

  // ===========================================================================
  // 32-bit depth words, two lines at 8x
  // ===========================================================================

  for (genvar unit = 0; unit < 2 * LineWords; unit++) begin : g_word
    localparam int unsigned Word = unit % LineWords;

    logic [              3:0]                    in_quad;
    logic [              3:0][SAMPLE_WORD_W-1:0] value;
    logic [              3:0]                    depth_write;
    logic [              3:0]                    stencil_write;
    logic [SAMPLE_WORD_W-1:0]                    data;
    logic [              3:0]                    byte_en;

    for (genvar count = 0; count < 4; count++) begin : g_count
      localparam int unsigned Places = places_of(LineWords, count);
      localparam int unsigned PlaceW = $clog2(Places);
      localparam int unsigned QuadUnits = 4 << count;
      localparam int unsigned Slot = (count < 3) ? slot_of(Word % QuadUnits, count) : unit;

      if (count == 3) begin : g_wide
        assign in_quad[count] = 1'b1;
      end else if (unit >= LineWords) begin : g_second
        assign in_quad[count] = 1'b0;
      end else if (Places == 1) begin : g_one
        assign in_quad[count] = 1'b1;
      end else begin : g_many
        assign in_quad[count] = pack_quad_idx[PlaceW-1:0] == PlaceW'(Word / QuadUnits);
      end

      assign value[count]         = pack_depth[Slot];
      assign depth_write[count]   = pack_depth_write[Slot];
      assign stencil_write[count] = pack_stencil_write[Slot];
    end

    always_comb begin
      data    = '0;
      byte_en = '0;
      if (pack_format != FMT_D16 && in_quad[pack_samples_log2]) begin
        data         = value[pack_samples_log2];
        byte_en[3:1] = {3{depth_write[pack_samples_log2]}};
        unique case (pack_format)
          FMT_D24S8:  byte_en[0] = stencil_write[pack_samples_log2];
          FMT_D32FS8: byte_en[0] = depth_write[pack_samples_log2];
          default:    byte_en[0] = 1'b0;
        endcase
      end
    end

    assign word_data[unit]    = data;
    assign word_byte_en[unit] = byte_en;
  end

  // ===========================================================================
  // 16-bit depth
  // ===========================================================================

  for (genvar unit = 0; unit < LineHalves; unit++) begin : g_half
    logic [ 3:0]       in_quad;
    logic [ 3:0][15:0] value;
    logic [ 3:0]       depth_write;
    logic [15:0]       data;
    logic [ 1:0]       byte_en;

    for (genvar count = 0; count < 4; count++) begin : g_count
      localparam int unsigned Places = places_of(LineHalves, count);
      localparam int unsigned PlaceW = $clog2(Places);
      localparam int unsigned QuadUnits = 4 << count;
      localparam int unsigned Slot = slot_of(unit % QuadUnits, count);

      if (Places == 1) begin : g_one
        assign in_quad[count] = 1'b1;
      end else begin : g_many
        assign in_quad[count] = pack_quad_idx[PlaceW-1:0] == PlaceW'(unit / QuadUnits);
      end

      assign value[count]       = pack_depth[Slot][15:0];
      assign depth_write[count] = pack_depth_write[Slot];
    end

    always_comb begin
      data    = '0;
      byte_en = '0;
      if (pack_format == FMT_D16 && in_quad[pack_samples_log2]) begin
        data    = value[pack_samples_log2];
        byte_en = {2{depth_write[pack_samples_log2]}};
      end
    end

    assign half_data[unit]    = data;
    assign half_byte_en[unit] = byte_en;
  end

  // ===========================================================================
  // Stencil plane
  // ===========================================================================

  for (genvar unit = 0; unit < LINE_BYTES; unit++) begin : g_stencil
    logic [          3:0]                in_quad;
    logic [          3:0][STENCIL_W-1:0] value;
    logic [          3:0]                stencil_write;
    logic [STENCIL_W-1:0]                data;
    logic                                byte_en;

    for (genvar count = 0; count < 4; count++) begin : g_count
      localparam int unsigned Places = places_of(LINE_BYTES, count);
      localparam int unsigned PlaceW = $clog2(Places);
      localparam int unsigned QuadUnits = 4 << count;
      localparam int unsigned Slot = slot_of(unit % QuadUnits, count);

      assign in_quad[count]       = pack_quad_idx[PlaceW-1:0] == PlaceW'(unit / QuadUnits);
      assign value[count]         = pack_stencil[Slot];
      assign stencil_write[count] = pack_stencil_write[Slot];
    end

    always_comb begin
      data    = '0;
      byte_en = 1'b0;
      if (pack_format == FMT_D32FS8 && in_quad[pack_samples_log2]) begin
        data    = value[pack_samples_log2];
        byte_en = stencil_write[pack_samples_log2];
      end
    end

    assign pack_stencil_data[unit*STENCIL_W+:STENCIL_W] = data;
    assign pack_stencil_byte_en[unit]                   = byte_en;
  end

  // ===========================================================================
  // Depth lines
  // ===========================================================================

  // The first line takes 16-bit or 32-bit units, which exclude each other by format
  assign pack_depth_data[0] = LINE_W'(word_data[LineWords-1:0]) | LINE_W'(half_data);
  assign pack_depth_byte_en[0] = LINE_BYTES'(word_byte_en[LineWords-1:0]) | LINE_BYTES'(half_byte_en);
  assign pack_depth_data[1] = LINE_W'(word_data[2*LineWords-1:LineWords]);
  assign pack_depth_byte_en[1] = LINE_BYTES'(word_byte_en[2*LineWords-1:LineWords]);

endmodule
