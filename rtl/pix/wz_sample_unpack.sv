// =============================================================================
// wz_sample_unpack.sv : Stored samples of one quad from its lines
// =============================================================================

module wz_sample_unpack
  import wz_pkg::*;
(
    input  wz_format_e                                     unpack_format,
    input  logic       [           1:0]                    unpack_samples_log2,
    input  logic       [QUAD_IDX_W-1:0]                    unpack_quad_idx,
    input  logic       [           1:0][       LINE_W-1:0] unpack_depth_lines,
    input  logic       [    LINE_W-1:0]                    unpack_stencil_line,
    output logic       [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] unpack_depth,
    output logic       [QUAD_COV_W-1:0][    STENCIL_W-1:0] unpack_stencil
);

  localparam int unsigned LineWords = LINE_BYTES / 4;
  localparam int unsigned LineHalves = LINE_BYTES / 2;

  // Unit of a sample slot in a line of line_units units, for a quad at the given place.
  // Slots past the sample count run on into the next pixel and wrap at the line end,
  // which the test never reads but the forwarding stage keeps bit for bit.
  function automatic int unsigned unit_of(input int unsigned count_log2, input int unsigned place,
                                          input int unsigned pixel, input int unsigned sample,
                                          input int unsigned line_units);
    return ((place << (count_log2 + 2)) + (pixel << count_log2) + sample) % line_units;
  endfunction

  logic [2*LineWords-1:0][SAMPLE_WORD_W-1:0] words;
  logic [ LineHalves-1:0][             15:0] halves;
  logic [ LINE_BYTES-1:0][    STENCIL_W-1:0] stencil_bytes;

  assign words         = unpack_depth_lines;
  assign halves        = unpack_depth_lines[0];
  assign stencil_bytes = unpack_stencil_line;

  for (genvar pixel = 0; pixel < QUAD_PIXELS; pixel++) begin : g_pixel
    for (genvar sample = 0; sample < MAX_SAMPLES; sample ++) begin : g_sample
      localparam int unsigned Slot = pixel * MAX_SAMPLES + sample;

      logic [3:0][SAMPLE_WORD_W-1:0] word_by_count;
      logic [3:0][             15:0] half_by_count;
      logic [3:0][    STENCIL_W-1:0] stencil_by_count;

      // ======================================================================
      // Candidates per sample count, one fixed unit per quad place
      // ======================================================================

      for (genvar count = 0; count < 4; count++) begin : g_count
        localparam int unsigned WordPlaces = (count < 3) ? (4 >> count) : 1;
        localparam int unsigned HalfPlaces = 8 >> count;
        localparam int unsigned StencilPlaces = 16 >> count;

        logic [   WordPlaces-1:0][SAMPLE_WORD_W-1:0] word_at;
        logic [   HalfPlaces-1:0][             15:0] half_at;
        logic [StencilPlaces-1:0][    STENCIL_W-1:0] stencil_at;

        // 32-bit depth, one line below 8x and two lines at 8x
        if (count < 3) begin : g_narrow
          for (genvar place = 0; place < WordPlaces; place++) begin : g_place
            assign word_at[place] = words[unit_of(count, place, pixel, sample, LineWords)];
          end
        end else begin : g_wide
          assign word_at[0] = words[Slot];
        end

        for (genvar place = 0; place < HalfPlaces; place++) begin : g_half
          assign half_at[place] = halves[unit_of(count, place, pixel, sample, LineHalves)];
        end

        for (genvar place = 0; place < StencilPlaces; place++) begin : g_stencil
          assign stencil_at[place] = stencil_bytes[unit_of(
              count, place, pixel, sample, LINE_BYTES
          )];
        end

        // Place of the quad in its line
        if (WordPlaces == 1) begin : g_word_one
          assign word_by_count[count] = word_at[0];
        end else begin : g_word_many
          assign word_by_count[count] = word_at[unpack_quad_idx[$clog2(WordPlaces)-1:0]];
        end

        if (HalfPlaces == 1) begin : g_half_one
          assign half_by_count[count] = half_at[0];
        end else begin : g_half_many
          assign half_by_count[count] = half_at[unpack_quad_idx[$clog2(HalfPlaces)-1:0]];
        end

        assign stencil_by_count[count] = stencil_at[unpack_quad_idx[$clog2(StencilPlaces)-1:0]];
      end

      // ======================================================================
      // Format select
      // ======================================================================

      logic [SAMPLE_WORD_W-1:0] word;
      logic [SAMPLE_WORD_W-1:0] depth_value;
      logic [    STENCIL_W-1:0] stencil_value;

      assign word = word_by_count[unpack_samples_log2];

      always_comb begin
        unique case (unpack_format)
          FMT_D16: begin
            depth_value   = {16'd0, half_by_count[unpack_samples_log2]};
            stencil_value = '0;
          end
          FMT_D24S8: begin
            depth_value   = word;
            stencil_value = word[STENCIL_W-1:0];
          end
          FMT_D32FS8: begin
            depth_value   = word;
            stencil_value = stencil_by_count[unpack_samples_log2];
          end
          default: begin
            depth_value   = word;
            stencil_value = '0;
          end
        endcase
      end

      assign unpack_depth[Slot]   = depth_value;
      assign unpack_stencil[Slot] = stencil_value;
    end
  end

endmodule
