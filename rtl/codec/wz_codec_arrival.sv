// =============================================================================
// wz_codec_arrival.sv : Block rules checked on each arriving beat
// =============================================================================

// Only the rules that one beat decides are checked here: header bits, plane code,
// reserved residuals and selectors of a one-plane block. The range of the expanded
// values is left to the decoder.
module wz_codec_arrival
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input  wz_format_e                      arrival_format,
    input  wz_tile_state_e                  arrival_state,
    input  logic           [           6:0] arrival_beat,
    input  logic           [AXI_DATA_W-1:0] arrival_data,
    input  logic                            arrival_one_plane_held,
    output logic                            arrival_one_plane,
    output logic                            arrival_bad
);

  logic [HEADER_W-1:0] used_mask;
  logic [ CHUNK_W-1:0] chunk;
  logic [ CHUNK_W-1:0] chunk_used;
  logic [         1:0] code;
  logic                header_bad;
  logic                field_bad;

  // ===========================================================================
  // Header chunk and plane code
  // ===========================================================================

  assign used_mask = (HEADER_W'(1) << header_used(arrival_format, arrival_state)) - 1'b1;
  assign chunk = arrival_data[AXI_DATA_W-1:FIELD_W];
  assign chunk_used = (arrival_beat < 7'(HEADER_CHUNKS)) ? used_mask[CHUNK_W*arrival_beat[1:0]+:CHUNK_W] : '0;
  assign code = chunk[1:0];

  assign arrival_one_plane = (arrival_beat == '0) ? (code == CODE_ONE_PLANE) : arrival_one_plane_held;

  always_comb begin
    header_bad = (chunk & ~chunk_used) != '0;
    if (arrival_beat == '0) begin
      header_bad |= (arrival_state == TSTATE_C41 && code != CODE_ONE_PLANE) ||
          (arrival_state == TSTATE_C21 && code != CODE_ONE_PLANE && code != CODE_TWO_PLANES);
    end
  end

  // ===========================================================================
  // Lane fields
  // ===========================================================================

  always_comb begin
    field_bad = 1'b0;
    if (arrival_state == TSTATE_C41) begin
      for (int unsigned slice = 0; slice < FIELD_W / SLICE41_W; slice++) begin
        for (int unsigned lane = 0; lane < SAMPLE_LANES; lane++) begin
          if (is_d16(arrival_format)) begin
            field_bad |= arrival_data[SLICE41_W*slice+D16_RES41*lane+:D16_RES41] == 3'b100;
          end else if (lane < WORD_LANES) begin
            field_bad |= arrival_data[SLICE41_W*slice+W32_RES41*lane+:W32_RES41] == 6'b10_0000;
          end
        end
      end
    end else begin
      for (int unsigned slice = 0; slice < FIELD_W / SLICE21_W; slice++) begin
        for (int unsigned lane = 0; lane < SAMPLE_LANES; lane++) begin
          if (is_d16(arrival_format)) begin
            field_bad |= arrival_data[SLICE21_W*slice+(D16_RES21+1)*lane+1+:D16_RES21] == 5'b1_0000;
            field_bad |= arrival_data[SLICE21_W*slice+(D16_RES21+1)*lane] && arrival_one_plane;
          end else if (lane < WORD_LANES) begin
            field_bad |= arrival_data[SLICE21_W*slice+(W32_RES21+1)*lane+1+:W32_RES21] == 11'b100_0000_0000;
            field_bad |= arrival_data[SLICE21_W*slice+(W32_RES21+1)*lane] && arrival_one_plane;
          end
        end
      end
    end
  end

  assign arrival_bad = header_bad || field_bad;

endmodule
